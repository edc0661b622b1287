# Read-chain settings for the model's own read-back tests. The seed is the
# output of "dv/model/model_seed.py 2.0 35 1,1.25,0.375" (least squares on the
# noiseless channel model at density 2.0, preamble at +-35 baud codes). The
# timing loop runs with proportional and integral shifts 4 and 10 for the
# first 328 bauds of a fragment (acq_len 6) and 5 and 13 after them.
reg 0x040=0x2bc
reg 0x044=0x1020
reg 0x048=0x2002
reg 0x04c=0xa028096
reg 0x050=0x60069544
reg 0x054=0
reg 0x060=0x300000
zone 14 ratio=0.9375 target=gpr3 budget=1 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
reg 0x05c=4
