# At a high SNR every sector converges at its first pass and is released
# with one global iteration of a budget of three
channel density=2.0 snr=30 jitter=1% seed=129
zone 14 ratio=0.9375 target=gpr3 budget=3 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
read zone=14 count=4 lba=29000
expect lba=29000 ok=1 flags=0x000 mask=0x3ff iter=1
expect lba=29001 ok=1 flags=0x000 mask=0x3ff iter=1
expect lba=29002 ok=1 flags=0x000 mask=0x3ff iter=1
expect lba=29003 ok=1 flags=0x000 mask=0x3ff iter=1
