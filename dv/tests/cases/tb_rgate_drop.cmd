# Read gate falls in the middle of the second sector. The truncated sector
# must carry the truncated flag, and its ok bit, recovered flag and forced
# flag are left to the model and the scheduler.
channel density=2.0 snr=24 jitter=2% seed=106
zone 14 ratio=0.9375 target=gpr3 budget=3 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
gate drop sector=1 at=20000
read zone=14 count=3 lba=7000
expect lba=7000 ok=1 flags=0x000
expect lba=7001 ok=2 flags=0x002 mask=0x3fa
expect lba=7002 ok=1 flags=0x000
