# After the reset of clk a servo command is offered in the first cycle and
# read with SV_RRO at its reset value, so its PES word is the first word.
# The fields are then enabled again for the next wedges.
channel density=2.0 snr=24 jitter=2% seed=233
servo wedge=1610 track=654 pos=-0.15 rro=11,-11
wait played
wait cycles=150
reg 0x090=0x04b00c01
servo wedge=1611 track=655 pos=0.25 rro=-22,22
servo wedge=1612 track=656 pos=0 rro=2047,-2048
