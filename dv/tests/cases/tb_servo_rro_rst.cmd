# Wedges with the RRO fields on, the first one cut by a reset of clk
channel density=2.0 snr=24 jitter=2% seed=232
reg 0x090=0x04b00c01
servo wedge=1600 track=321 pos=0.1 rro=-1234,1234
servo wedge=1601 track=322 pos=0.2 rro=432,-432
