# After the clk reset the zone table is empty, so the first read is illegal.
# The registers and the zone are then loaded again, and a read with a cut
# sector followed at once by a whole one runs.
channel density=2.0 snr=30 jitter=1% seed=881 data=881
read zone=14 count=1 lba=12800
expect lba=12800 ok=0 flags=0x040
reg 0x040=0x2bc
reg 0x044=0x1020
reg 0x048=0x2002
reg 0x04c=0xa028096
reg 0x050=0x69523
reg 0x054=0
reg 0x060=0x300000
reg 0x05c=4
zone 14 ratio=0.9375 target=gpr3 budget=3 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
gate drop sector=1 at=3000 next=8
read zone=14 count=3 lba=12900
expect lba=12900 ok=1 flags=0x000
expect lba=12902 ok=1 flags=0x000
