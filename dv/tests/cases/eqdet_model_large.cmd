# Read-chain settings for the equalizer, loop detector and sync-mark detector
# checked against the reference model in the large build: the model's own
# read-back settings with adaptation on (tap step 2^-9, target step 2^-5) and
# the seed shared half and half between the two readers.
reg 0x040=0x2bc
reg 0x044=0x1020
reg 0x048=0x2002
reg 0x04c=0xa028096
reg 0x050=0x695a5
reg 0x054=0x509
reg 0x060=0x300000
zone 14 ratio=0.9375 target=gpr3 budget=1 seed0=-0.02660,0.05780,-0.22870,0.25055,0.33080,-0.08570,-0.03975,0.00175,-0.00640,-0.00285,-0.00015,-0.00455 seed1=-0.02660,0.05780,-0.22870,0.25055,0.33080,-0.08570,-0.03975,0.00175,-0.00640,-0.00285,-0.00015,-0.00455
