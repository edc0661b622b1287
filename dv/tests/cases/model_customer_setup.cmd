# Read-chain settings for running the customer's lines through the model.
# They differ from model_readchain.cmd in three fields: the zone line keeps
# the default seed, so adaptation is on (tap and target steps 2^-8), the
# timing loop uses its tracking gains from the start (the acquisition gains
# of model_readchain.cmd lose lock while the equalizer is still far from
# converged), and a decoder pass runs four local iterations.
reg 0x040=0x2bc
reg 0x044=0x1020
reg 0x048=0x2002
reg 0x04c=0xa028096
reg 0x050=0x695a5
reg 0x054=0x808
reg 0x05c=4
reg 0x060=0x300000
channel snr=30 jitter=1%
