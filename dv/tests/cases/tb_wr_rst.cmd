# Four sectors written and read back, interrupted in the second sector's
# fragment by a reset of one clock domain
channel density=2.0 snr=30 jitter=1% seed=209 data=209
zone 14 ratio=0.9375 target=gpr3 budget=3 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
write zone=14 count=4 lba=29000
read zone=14 count=4 lba=29000
