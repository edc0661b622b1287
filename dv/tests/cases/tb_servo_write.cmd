# Servo wedges between the sectors of a write and inside the split of its
# sector 1
channel density=2.0 snr=24 jitter=2% seed=211 wedges=1
zone 14 ratio=0.9375 target=gpr3 budget=3 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
write zone=14 count=3 split=1@1000 lba=23000
servo wedge=1200 track=900 pos=0.2
servo wedge=1201 track=901 pos=-0.3
servo wedge=1202 track=902 pos=0.05
