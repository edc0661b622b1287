# After the reset of clk the registers are read against the register table
# before this episode starts. The read chain is then set up again and two
# sectors are read.
channel density=2.0 snr=24 jitter=2% seed=306
reg 0x040=0x2bc
reg 0x044=0x1020
reg 0x048=0x2002
reg 0x04c=0xa028096
reg 0x050=0x69523
reg 0x054=0
reg 0x060=0x300000
reg 0x05c=4
zone 14 ratio=0.9375 target=gpr3 budget=3 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
read zone=14 count=2 lba=34600
