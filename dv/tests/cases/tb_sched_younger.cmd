# The first sector needs its full budget while the three after it converge
# at their first pass, so younger sectors are ready while it iterates
channel density=2.0 snr=24 jitter=2% seed=123
zone 14 ratio=0.9375 target=gpr3 budget=3 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
burst sector=0 start=3000 len=4000 snr=12
read zone=14 count=4 lba=23000
expect lba=23001 ok=1 flags=0x000 mask=0x3ff iter=1
expect lba=23002 ok=1 flags=0x000 mask=0x3ff iter=1
expect lba=23003 ok=1 flags=0x000 mask=0x3ff iter=1
