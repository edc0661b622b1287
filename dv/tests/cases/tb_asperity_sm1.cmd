# Asperity over the end of the preamble and SM1 of the second sector,
# recovered through SM2
channel density=2.0 snr=24 jitter=2% seed=107
zone 14 ratio=0.9375 target=gpr3 budget=3 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
asperity sector=1 start=96 len=64 amp=6
read zone=14 count=3 lba=8000
expect lba=8000 ok=1 flags=0x000
expect lba=8001 ok=1 flags=0x001
expect lba=8002 ok=1 flags=0x000
