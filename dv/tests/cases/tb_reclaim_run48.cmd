# One read of 48 sectors in which every sector but the 25th and the last is
# cut 3,000 bits into its data, each next gate eight steps after the fall.
# The buffer fills with cut sectors that give their slots up in turn. The
# read ends, in order, and both whole sectors are decoded.
channel density=2.0 snr=30 jitter=1% seed=851 data=851
zone 14 ratio=0.9375 target=gpr3 budget=3 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
gate drop sector=0 at=3200 next=8
gate drop sector=1 at=3200 next=8
gate drop sector=2 at=3200 next=8
gate drop sector=3 at=3200 next=8
gate drop sector=4 at=3200 next=8
gate drop sector=5 at=3200 next=8
gate drop sector=6 at=3200 next=8
gate drop sector=7 at=3200 next=8
gate drop sector=8 at=3200 next=8
gate drop sector=9 at=3200 next=8
gate drop sector=10 at=3200 next=8
gate drop sector=11 at=3200 next=8
gate drop sector=12 at=3200 next=8
gate drop sector=13 at=3200 next=8
gate drop sector=14 at=3200 next=8
gate drop sector=15 at=3200 next=8
gate drop sector=16 at=3200 next=8
gate drop sector=17 at=3200 next=8
gate drop sector=18 at=3200 next=8
gate drop sector=19 at=3200 next=8
gate drop sector=20 at=3200 next=8
gate drop sector=21 at=3200 next=8
gate drop sector=22 at=3200 next=8
gate drop sector=23 at=3200 next=8
gate drop sector=25 at=3200 next=8
gate drop sector=26 at=3200 next=8
gate drop sector=27 at=3200 next=8
gate drop sector=28 at=3200 next=8
gate drop sector=29 at=3200 next=8
gate drop sector=30 at=3200 next=8
gate drop sector=31 at=3200 next=8
gate drop sector=32 at=3200 next=8
gate drop sector=33 at=3200 next=8
gate drop sector=34 at=3200 next=8
gate drop sector=35 at=3200 next=8
gate drop sector=36 at=3200 next=8
gate drop sector=37 at=3200 next=8
gate drop sector=38 at=3200 next=8
gate drop sector=39 at=3200 next=8
gate drop sector=40 at=3200 next=8
gate drop sector=41 at=3200 next=8
gate drop sector=42 at=3200 next=8
gate drop sector=43 at=3200 next=8
gate drop sector=44 at=3200 next=8
gate drop sector=45 at=3200 next=8
gate drop sector=46 at=3200 next=8
read zone=14 count=48 lba=11000
expect lba=11024 ok=1 flags=0x000
expect lba=11047 ok=1 flags=0x000
