# A gap of 2,500 bits between sectors ends hard sector 0's iterative pass
# just as younger sector 1's first decoder pass starts its write-out, so the
# preemption that falls due is held off until the pass ends. A milder burst
# keeps sector 1's first pass from stopping early, so that it reaches its
# write-out. Sector 2 is hard as well, and every later pass is compared bit for
# bit.
channel density=2.0 snr=24 jitter=2% gap=2500 wedge=2500 seed=130
zone 14 ratio=0.9375 target=gpr3 budget=3 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
burst sector=0 start=3000 len=4000 snr=12
burst sector=1 start=3000 len=3000 snr=18
burst sector=2 start=3000 len=4000 snr=12
read zone=14 count=4 lba=24000
