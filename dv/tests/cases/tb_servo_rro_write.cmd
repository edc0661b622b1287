# Servo wedges with the RRO fields on between the sectors of a write and
# inside the split of its sector 1
channel density=2.0 snr=24 jitter=2% seed=228 wedges=1
zone 14 ratio=0.9375 target=gpr3 budget=3 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
reg 0x090=0x04b00c01
write zone=14 count=3 split=1@1000 lba=25000
servo wedge=1300 track=910 pos=0.2 rro=-700,700
servo wedge=1301 track=911 pos=-0.3 rro=1999,-1999 rro_parity=write
servo wedge=1302 track=912 pos=0.05 rro=-3,4
