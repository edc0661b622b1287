# 32 back-to-back sectors with one in ten made to need its full budget
channel density=2.0 snr=24 jitter=2% seed=122
zone 14 ratio=0.9375 target=gpr3 budget=3 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
burst sector=5 start=3000 len=4000 snr=12
burst sector=15 start=3000 len=4000 snr=12
burst sector=25 start=3000 len=4000 snr=12
read zone=14 count=32 lba=22000
