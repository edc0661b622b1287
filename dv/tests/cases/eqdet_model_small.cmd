# Read-chain settings for the equalizer, loop detector and sync-mark detector
# checked against the reference model in the small build: the model's own
# read-back settings with adaptation on (tap step 2^-9, target step 2^-5).
reg 0x040=0x2bc
reg 0x044=0x1020
reg 0x048=0x2002
reg 0x04c=0xa028096
reg 0x050=0x695a5
reg 0x054=0x509
reg 0x060=0x300000
zone 14 ratio=0.9375 target=gpr3 budget=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
