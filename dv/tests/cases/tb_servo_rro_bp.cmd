# Back-to-back servo wedges with the RRO fields on, read by a consumer that
# takes one word at a time and holds the next, so that a gate often finds
# both words of the wedge before it still held
channel density=2.0 snr=24 jitter=2% seed=226
reg 0x090=0x04b00c01
servo wedge=1100 track=700 pos=-0.193 rro=-527,-160
servo wedge=1101 track=703 pos=+0.133 rro=-204,-514
servo wedge=1102 track=706 pos=-0.296 rro=-296,365
servo wedge=1103 track=709 pos=-0.376 rro=-1014,-1930
servo wedge=1104 track=712 pos=+0.394 rro=-847,-1353
servo wedge=1105 track=715 pos=+0.297 rro=101,1647
servo wedge=1106 track=718 pos=+0.196 rro=-906,54
servo wedge=1107 track=721 pos=-0.115 rro=-131,1939
servo wedge=1108 track=724 pos=+0.319 rro=1471,935
servo wedge=1109 track=727 pos=+0.311 rro=522,-1087
servo wedge=1110 track=730 pos=-0.123 rro=105,1625
servo wedge=1111 track=733 pos=+0.043 rro=-944,1559
servo wedge=1112 track=736 pos=+0.141 rro=1584,-602
servo wedge=1113 track=739 pos=-0.165 rro=-579,870
servo wedge=1114 track=742 pos=-0.197 rro=1715,96
servo wedge=1115 track=745 pos=+0.084 rro=1194,-977
servo wedge=1116 track=748 pos=+0.062 rro=-120,-118
servo wedge=1117 track=751 pos=+0.309 rro=953,-975
servo wedge=1118 track=754 pos=-0.341 rro=1750,1144
servo wedge=1119 track=757 pos=-0.398 rro=1427,-1695
servo wedge=1120 track=760 pos=-0.220 rro=2031,1598
servo wedge=1121 track=763 pos=+0.111 rro=-740,1339
servo wedge=1122 track=766 pos=+0.189 rro=10,824
servo wedge=1123 track=769 pos=-0.238 rro=1022,-926
