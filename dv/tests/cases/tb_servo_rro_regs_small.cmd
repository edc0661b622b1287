# SV_RRO writes landing in each phase of a wedge, for the small build: before
# its command is taken, in its PES part, in its RRO field before the PES
# word, and between its PES and RRO words. Each write is an ENABLE clear,
# an ENABLE set or a change of BITS. The wedge keeps the fields latched at
# its command, and a case line after the write gives the next command the
# new value, as the block applies it. The wait before each write is counted
# from the command's acceptance.
channel density=2.0 snr=24 jitter=2% seed=231
reg 0x090=0x04b00c01
servo wedge=1500 track=200 pos=0.1 rro=1000,-1000
wait played
wait cycles=150
# ENABLE cleared and set before the command is taken
reg 0x090=0x04b00c00
servo wedge=1501 track=201 pos=0.1 rro=-1000,1000
wait played
wait cycles=150
reg 0x090=0x04b00c01
servo wedge=1502 track=202 pos=0.1 rro=1500,-1500
wait played
wait cycles=150
# ENABLE cleared and set in phase 1, 154 cycles after the command
servo wedge=1503 track=203 pos=0.1 rro=-1500,1500
wait cycles=154
reg 0x090=0x04b00c00
wait played
wait cycles=150
servo wedge=1504 track=204 pos=0.1 rro=25,-26
wait cycles=154
reg 0x090=0x04b00c01
wait played
wait cycles=150
# ENABLE cleared and set in phase 2, 290 cycles after the command
servo wedge=1505 track=205 pos=0.1 rro=-1500,1500
wait cycles=290
reg 0x090=0x04b00c00
wait played
wait cycles=150
servo wedge=1506 track=206 pos=0.1 rro=25,-26
wait cycles=290
reg 0x090=0x04b00c01
wait played
wait cycles=150
# ENABLE cleared and set in phase 3, 354 cycles after the command
servo wedge=1507 track=207 pos=0.1 rro=-1500,1500
wait cycles=354
reg 0x090=0x04b00c00
wait played
wait cycles=150
servo wedge=1508 track=208 pos=0.1 rro=25,-26
wait cycles=354
reg 0x090=0x04b00c01
wait played
wait cycles=150
# BITS from 12 to 16 before the command, then changed in each phase
reg 0x090=0x04b01001
servo wedge=1509 track=209 pos=0.1 rro=-32768,32767
wait played
wait cycles=150
servo wedge=1510 track=210 pos=0.1 rro=30000,-30000
wait cycles=154
reg 0x090=0x04b00c01
wait played
wait cycles=150
servo wedge=1511 track=211 pos=0.1 rro=-2048,2047
wait cycles=290
reg 0x090=0x04b01001
wait played
wait cycles=150
servo wedge=1512 track=212 pos=0.1 rro=30000,-30000
wait cycles=354
reg 0x090=0x04b00c01
wait played
wait cycles=150
servo wedge=1513 track=213 pos=0.1 rro=-7,8
