# A one-fragment read whose gate falls 72 bits after it rises, with a read of a
# zone at another step queued behind it, so that the step changes while the
# first fragment's acquisition estimate is still in computation. The estimate
# must keep the step and ratio of its own fragment.
channel density=2.0 snr=24 jitter=2% seed=216
zone 14 ratio=0.9375 target=gpr3 budget=3 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
zone 15 ratio=0.5 target=gpr3 budget=3 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
gate drop sector=0 at=40
read zone=14 count=1 lba=31200
read zone=15 count=2 lba=31300
