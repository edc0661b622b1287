# A wedge format other than the reset one, written ahead of every servo
# command: mark threshold 2000 (SV_SAM), search window 400 to 480 (SV_WIN),
# 12 Gray bits and a burst period of 8 samples (SV_FMT), bursts of 40
# samples every 48 from 212 samples after the mark (SV_BURST). Wedge 1304
# has its mark before the window and wedge 1305 has none.
channel density=2.0 snr=24 jitter=2% seed=212
reg 0x070=0x07d046f8
reg 0x074=0x01e00190
reg 0x078=0x1004000c
reg 0x07c=0x030280d4
servo wedge=1300 track=0x0abc pos=0
servo wedge=1301 track=0x0abd pos=0.3
servo wedge=1302 track=0x0fff pos=-0.45
servo wedge=1303 track=0x0800 pos=0.2 shift=25
servo wedge=1304 track=0x07ff pos=-0.2 shift=-60
servo wedge=1305 track=0x0123 pos=0.1 mark=off
