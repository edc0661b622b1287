# Off-track sweep across a full track, on an even and an odd track ID, and
# past the track edges to 0.75 track, where the PES stays linear
channel density=2.0 snr=24 jitter=2% seed=201
servo wedge=100 track=1234 pos=-0.5000
servo wedge=101 track=1234 pos=-0.4375
servo wedge=102 track=1234 pos=-0.3750
servo wedge=103 track=1234 pos=-0.3125
servo wedge=104 track=1234 pos=-0.2500
servo wedge=105 track=1234 pos=-0.1875
servo wedge=106 track=1234 pos=-0.1250
servo wedge=107 track=1234 pos=-0.0625
servo wedge=108 track=1234 pos=+0.0000
servo wedge=109 track=1234 pos=+0.0625
servo wedge=110 track=1234 pos=+0.1250
servo wedge=111 track=1234 pos=+0.1875
servo wedge=112 track=1234 pos=+0.2500
servo wedge=113 track=1234 pos=+0.3125
servo wedge=114 track=1234 pos=+0.3750
servo wedge=115 track=1234 pos=+0.4375
servo wedge=116 track=1234 pos=+0.5000
servo wedge=117 track=1234 pos=-0.7500
servo wedge=118 track=1234 pos=-0.6250
servo wedge=119 track=1234 pos=+0.6250
servo wedge=120 track=1234 pos=+0.7500
servo wedge=200 track=4321 pos=-0.5000
servo wedge=201 track=4321 pos=-0.3750
servo wedge=202 track=4321 pos=-0.2500
servo wedge=203 track=4321 pos=-0.1250
servo wedge=204 track=4321 pos=+0.0000
servo wedge=205 track=4321 pos=+0.1250
servo wedge=206 track=4321 pos=+0.2500
servo wedge=207 track=4321 pos=+0.3750
servo wedge=208 track=4321 pos=+0.5000
