# Eight back-to-back sectors at a marginal SNR with a budget of three global
# iterations, and a noise burst over most of sector 5's data
channel density=2.0 snr=20.5 jitter=2% seed=311
zone 14 ratio=0.9375 target=gpr3 budget=3 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
burst sector=5 start=2000 len=6000 snr=14
read zone=14 count=8 lba=7000
