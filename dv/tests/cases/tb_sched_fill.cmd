# A run of eight failing sectors fills the buffer, so the scheduler must
# force sectors out in order without an overrun
channel density=2.0 snr=24 jitter=2% seed=126
zone 14 ratio=0.9375 target=gpr3 budget=3 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
burst sector=1 start=2000 len=8000 snr=10
burst sector=2 start=2000 len=8000 snr=10
burst sector=3 start=2000 len=8000 snr=10
burst sector=4 start=2000 len=8000 snr=10
burst sector=5 start=2000 len=8000 snr=10
burst sector=6 start=2000 len=8000 snr=10
burst sector=7 start=2000 len=8000 snr=10
burst sector=8 start=2000 len=8000 snr=10
read zone=14 count=10 lba=26000
