# A one-fragment read whose gate falls 72 bits after it rises, with a read of
# another zone queued behind it, so that the second read is dispatched before
# the first one's samples reach the equalizer. Each read must run on its own
# zone entry (same step, different target).
channel density=2.0 snr=24 jitter=2% seed=215
zone 14 ratio=0.9375 target=gpr3 budget=3 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
zone 15 ratio=0.9375 target=gpr2 budget=3 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
gate drop sector=0 at=40
read zone=14 count=1 lba=31000
read zone=15 count=2 lba=31100
