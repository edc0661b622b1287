# PES and RRO word latencies with the RRO fields on, the mark early and late
# in its search window, the disk 0.5% fast and slow, and fields of 12, 1 and
# 16 bits. SV_RWIN stays at its reset value, the same in both builds.
channel density=2.0 snr=24 jitter=2% seed=229
reg 0x090=0x04b00c01
servo wedge=1400 track=10 pos=0 shift=-60 rro=-2048,2047
servo wedge=1401 track=11 pos=0.2 shift=-30 rro=1234,-1234
servo wedge=1402 track=12 pos=-0.2 shift=0 rro=0,-1
servo wedge=1403 track=13 pos=0.4 shift=30 rro=77,-78
servo wedge=1404 track=14 pos=-0.4 shift=60 rro=2047,-2048
channel offset=0.5%
servo wedge=1405 track=15 pos=0.1 shift=20 rro=-999,999
channel offset=-0.5%
servo wedge=1406 track=16 pos=-0.1 shift=-20 rro=555,-556
channel offset=0
wait played
reg 0x090=0x04b00101
servo wedge=1407 track=17 pos=0 shift=-45 rro=-1,0
servo wedge=1408 track=18 pos=0.1 shift=45 rro=0,-1
wait played
reg 0x090=0x04b01001
servo wedge=1409 track=19 pos=0 shift=-50 rro=-32768,32767
servo wedge=1410 track=20 pos=-0.1 shift=50 rro=32767,-32768
