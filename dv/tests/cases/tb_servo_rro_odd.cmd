# With the RRO fields on: a wedge without its servo mark, whose RRO word
# follows the PES word at once, and wedges whose gate falls inside the RRO
# field (in the RRO window, among the dibits and at the last dibit), each
# followed by ordinary wedges
channel density=2.0 snr=24 jitter=2% seed=223
reg 0x090=0x04b00c01
servo wedge=800 track=10 pos=0.1 rro=100,-200
servo wedge=801 track=11 pos=-0.1 rro=-300,400 mark=off
servo wedge=802 track=12 pos=0.2 rro=500,-600
servo wedge=803 track=13 pos=0 rro=-700,800
servo wedge=804 track=14 pos=0.05 rro=900,-1000 drop=1300
servo wedge=805 track=15 pos=-0.2 rro=-1100,1200
servo wedge=806 track=16 pos=0.15 rro=1300,-1400 drop=1095
servo wedge=807 track=17 pos=0 rro=-1500,1600
servo wedge=808 track=18 pos=-0.05 rro=1700,-1800 drop=1500
servo wedge=809 track=19 pos=0.1 rro=-1900,2000
servo wedge=810 track=20 pos=0.1 rro=11,-22 mark=off
servo wedge=811 track=21 pos=-0.1 rro=-33,44
