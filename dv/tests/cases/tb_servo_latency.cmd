# PES latency with the mark early and late in its search window and the
# disk 0.5% fast and slow
channel density=2.0 snr=24 jitter=2% seed=210
servo wedge=1100 track=10 pos=0 shift=-60
servo wedge=1101 track=11 pos=0.2 shift=-30
servo wedge=1102 track=12 pos=-0.2 shift=0
servo wedge=1103 track=13 pos=0.4 shift=30
servo wedge=1104 track=14 pos=-0.4 shift=60
channel offset=0.5%
servo wedge=1105 track=15 pos=0.1 shift=20
channel offset=-0.5%
servo wedge=1106 track=16 pos=-0.1 shift=-20
