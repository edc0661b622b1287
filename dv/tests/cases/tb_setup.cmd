# Register settings of the read chain at the nominal channel: asperity
# threshold and guards, sync-mark threshold, run and windows, loop gains
# (timing loop shifts 3 and 9 until the sync mark, 5 and 13 after it),
# adaptation off, the preamble amplitude target and four local iterations per
# decoder pass. They are the read-chain settings of the reference model's own
# read-back test.
reg 0x040=0x2bc
reg 0x044=0x1020
reg 0x048=0x2002
reg 0x04c=0xa028096
reg 0x050=0x69523
reg 0x054=0
reg 0x060=0x300000
reg 0x05c=4
