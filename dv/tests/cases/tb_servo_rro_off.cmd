# The RRO fields recorded after burst D but disabled, first at the reset
# value of SV_RRO and then with its other fields changed: every wedge gives
# its PES word alone, with tlast, at the release 1.0 latency
channel density=2.0 snr=24 jitter=2% seed=222
servo wedge=700 track=300 pos=-0.141 rro=-813,1186
servo wedge=701 track=301 pos=+0.121 rro=-1455,-1277
servo wedge=702 track=302 pos=-0.107 rro=-1573,-290
servo wedge=703 track=303 pos=-0.370 rro=1504,1377
servo wedge=704 track=304 pos=-0.344 rro=-1305,1429
servo wedge=705 track=305 pos=-0.353 rro=-1034,-220
wait played
reg 0x090=0x03e81000
servo wedge=710 track=310 pos=+0.105 rro=-24660,19225
servo wedge=711 track=311 pos=-0.360 rro=-3791,-26663
servo wedge=712 track=312 pos=+0.045 rro=-15313,5191
servo wedge=713 track=313 pos=-0.065 rro=-17329,7665
servo wedge=714 track=314 pos=+0.048 rro=-9080,-19261
servo wedge=715 track=315 pos=+0.065 rro=-8144,16042
servo wedge=716 track=316 pos=0.1 mark=off rro=5,6
