# After the reset of clk the store is empty and the zone table too. The
# first read, offered in the first cycle after the reset, is illegal. The
# registers are then loaded again and an avg read of LBA 50000 decodes
# alone.
channel density=2.0 snr=24 jitter=2% seed=412
read zone=14 count=1 lba=50000 avg
expect lba=50000 ok=0 flags=0x040 iter=0 user=0x00
wait status
avg stat
reg 0x040=0x2bc
reg 0x044=0x1020
reg 0x048=0x2002
reg 0x04c=0xa028096
reg 0x050=0x69523
reg 0x054=0
reg 0x060=0x300000
reg 0x05c=4
zone 14 ratio=0.9375 target=gpr3 budget=3 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
burst sector=0 start=1300 len=35600 snr=17
read zone=14 count=1 lba=50000 avg keep
wait status
avg stat
expect lba=50000 ok=0 flags=0x000 mask=0x0f8 user=0x21
