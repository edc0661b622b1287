# Off-track sweep with the RRO fields on, their values over the full
# range of 12 bits with both extremes, then fields of 16 bits and of one
# bit. SV_RRO is written only once the wedges before it have played,
# because the block applies a write at once and the model from the next
# servo command of the case.
channel density=2.0 snr=24 jitter=2% seed=221
reg 0x090=0x04b00c01
servo wedge=600 track=2345 pos=-0.5000 rro=-2048,2047
servo wedge=601 track=2345 pos=-0.4375 rro=2047,-2048
servo wedge=602 track=2345 pos=-0.3750 rro=-1,0
servo wedge=603 track=2345 pos=-0.3125 rro=0,-1
servo wedge=604 track=2345 pos=-0.2500 rro=1,-2
servo wedge=605 track=2345 pos=-0.1875 rro=1023,-1024
servo wedge=606 track=2345 pos=-0.1250 rro=-1024,1023
servo wedge=607 track=2345 pos=-0.0625 rro=2046,-2047
servo wedge=608 track=2345 pos=+0.0000 rro=-2047,2046
servo wedge=609 track=2345 pos=+0.0625 rro=255,-256
servo wedge=610 track=2345 pos=+0.1250 rro=-513,512
servo wedge=611 track=2345 pos=+0.1875 rro=100,-100
servo wedge=612 track=5432 pos=+0.2500 rro=1500,-1700
servo wedge=613 track=5432 pos=+0.3125 rro=-1234,567
servo wedge=614 track=5432 pos=+0.3750 rro=2000,-3
servo wedge=615 track=5432 pos=+0.4375 rro=-2000,3
servo wedge=616 track=5432 pos=+0.5000 rro=7,-7
servo wedge=617 track=5432 pos=-0.7500 rro=512,511
servo wedge=618 track=5432 pos=-0.6250 rro=-512,-511
servo wedge=619 track=5432 pos=+0.6250 rro=2047,2047
servo wedge=620 track=5432 pos=+0.7500 rro=-2048,-2048
servo wedge=621 track=5432 pos=-0.2500 rro=1365,-1366
servo wedge=622 track=5432 pos=+0.2500 rro=-1366,1365
wait played
reg 0x090=0x04b01001
servo wedge=640 track=77 pos=0.1 rro=-32768,32767
servo wedge=641 track=78 pos=-0.1 rro=32767,-32768
servo wedge=642 track=79 pos=0.2 rro=-12345,23456
wait played
reg 0x090=0x04b00101
servo wedge=650 track=80 pos=0 rro=-1,0
servo wedge=651 track=81 pos=0.3 rro=0,-1
