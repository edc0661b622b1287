# After the reset of clk a servo command is offered in the first cycle, and
# its wedge is read with the registers at their reset values
channel density=2.0 snr=24 jitter=2% seed=209
servo wedge=1010 track=654 pos=-0.15
servo wedge=1011 track=655 pos=0.35
