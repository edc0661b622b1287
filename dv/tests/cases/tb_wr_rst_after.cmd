# After a reset of clk the zone table is empty, so the first write is
# illegal. Its data is consumed and its status sent before the zone is loaded
# again, and the two sectors written after that are read back.
channel density=2.0 snr=30 jitter=1% seed=210 data=210
write zone=14 count=1 lba=29100
expect lba=29100 ok=0 flags=0x040
wait status
reg 0x040=0x2bc
reg 0x044=0x1020
reg 0x048=0x2002
reg 0x04c=0xa028096
reg 0x050=0x69523
reg 0x054=0
reg 0x060=0x300000
reg 0x05c=4
zone 14 ratio=0.9375 target=gpr3 budget=3 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
write zone=14 count=2 lba=29200
read zone=14 count=2 lba=29200
