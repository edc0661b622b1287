# Servo wedges with the RRO fields on between the sectors of a read and
# inside the split of its sector 2, with the earlier sectors still being
# decoded
channel density=2.0 snr=24 jitter=2% seed=227 wedges=1
zone 14 ratio=0.9375 target=gpr3 budget=3 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
reg 0x090=0x04b00c01
read zone=14 count=4 split=2@1874 lba=24000
servo wedge=1200 track=110 pos=0.1 rro=1000,-1000
servo wedge=1201 track=111 pos=-0.2 rro=-2048,2047
servo wedge=1202 track=112 pos=0.3 rro=17,-18 rro_parity=read
servo wedge=1203 track=113 pos=-0.05 rro=2047,-2048
servo wedge=1204 track=114 pos=0 rro=-5,6
