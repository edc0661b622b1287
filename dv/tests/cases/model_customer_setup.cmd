# Read-chain settings for running the customer's lines through the model:
# those of model_readchain.cmd with adaptation on (tap and target steps
# 2^-8), because the customer's zone line keeps the default seed, and four
# local iterations per decoder pass.
reg 0x040=0x2bc
reg 0x044=0x1020
reg 0x048=0x2002
reg 0x04c=0xa028096
reg 0x050=0x695a5
reg 0x054=0x808
reg 0x05c=4
reg 0x060=0x300000
channel snr=30 jitter=1%
