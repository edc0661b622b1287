# Servo wedges between the sectors of a read and inside the split of its
# sector 2, with the earlier sectors still being decoded
channel density=2.0 snr=24 jitter=2% seed=206 wedges=1
zone 14 ratio=0.9375 target=gpr3 budget=3 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
read zone=14 count=4 split=2@1874 lba=21000
servo wedge=800 track=100 pos=0.1
servo wedge=801 track=101 pos=-0.2
servo wedge=802 track=102 pos=0.3
servo wedge=803 track=103 pos=-0.05
servo wedge=804 track=104 pos=0
