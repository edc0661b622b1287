# RRO fields read at 9 dB SNR, so that some RRO words carry the
# low-confidence flag and some values are decided wrong. The servo mark
# threshold is lowered to 1800 so that most marks are still found.
channel density=2.0 snr=9 jitter=2% seed=225
reg 0x070=0x070846f8
reg 0x090=0x04b00c01
servo wedge=1000 track=600 pos=-0.029 rro=1766,1653
servo wedge=1001 track=601 pos=+0.005 rro=-493,-536
servo wedge=1002 track=602 pos=+0.182 rro=1849,-523
servo wedge=1003 track=603 pos=-0.244 rro=437,-887
servo wedge=1004 track=604 pos=-0.246 rro=-1705,1197
servo wedge=1005 track=605 pos=+0.279 rro=-758,-1926
servo wedge=1006 track=606 pos=+0.199 rro=-1531,-1561
servo wedge=1007 track=607 pos=-0.279 rro=-67,-1802
servo wedge=1008 track=608 pos=+0.167 rro=624,1560
servo wedge=1009 track=609 pos=+0.055 rro=-448,-134
servo wedge=1010 track=610 pos=+0.084 rro=2046,-2011
servo wedge=1011 track=611 pos=+0.097 rro=1698,230
servo wedge=1012 track=612 pos=-0.056 rro=-1367,32
servo wedge=1013 track=613 pos=-0.111 rro=-167,319
servo wedge=1014 track=614 pos=-0.282 rro=-1164,1232
servo wedge=1015 track=615 pos=-0.235 rro=335,1118
# The same reader at the nominal SNR
channel snr=24
servo wedge=1020 track=620 pos=-0.260 rro=-1910,-2044
servo wedge=1021 track=621 pos=-0.172 rro=-1620,1802
servo wedge=1022 track=622 pos=-0.075 rro=1207,1390
