# A sector read and its statistics, then every writable register but
# NP_DATA moved away from its reset value, an illegal write and a write of
# three sectors that a reset of clk cuts. The read-chain registers change
# only after the read, because the write path does not use them.
channel density=2.0 snr=24 jitter=2% seed=305 data=305
zone 14 ratio=0.9375 target=gpr3 budget=3 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
reg 0x028=0x180
read zone=14 count=1 lba=34300
wait status
stats read
reg 0x014=0x1f
reg 0x018=0x100000
reg 0x040=0x300
reg 0x044=0x1830
reg 0x048=0x3001
reg 0x04c=0xb0280a0
reg 0x050=0x695a5
reg 0x054=0x509
reg 0x058=0x10
reg 0x05c=6
reg 0x060=0x310000
reg 0x068=3
reg 0x070=0x07d046f8
reg 0x074=0x01e00190
reg 0x078=0x200c0110
reg 0x07c=0x030280d4
reg 0x090=0x04b00c01
reg 0x094=0x02b00290
reg 0x098=0xd8
precomp table=0,1,2,3
write zone=13 count=1 lba=34400
expect lba=34400 ok=0 flags=0x040
write zone=14 count=3 lba=34500
