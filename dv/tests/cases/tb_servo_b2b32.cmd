# Servo wedges between every two sectors of a 32-sector read and inside the
# split of sector 9
channel density=2.0 snr=24 jitter=2% seed=207 wedges=1
zone 14 ratio=0.9375 target=gpr3 budget=3 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
read zone=14 count=32 split=9@1874 lba=22000
servo wedge=900 track=5000 pos=-0.354
servo wedge=901 track=5001 pos=+0.081
servo wedge=902 track=5002 pos=-0.352
servo wedge=903 track=5003 pos=+0.479
servo wedge=904 track=5004 pos=+0.460
servo wedge=905 track=5005 pos=+0.378
servo wedge=906 track=5006 pos=+0.211
servo wedge=907 track=5007 pos=-0.254
servo wedge=908 track=5008 pos=-0.369
servo wedge=909 track=5009 pos=-0.220
servo wedge=910 track=5010 pos=+0.434
servo wedge=911 track=5011 pos=+0.327
servo wedge=912 track=5012 pos=-0.019
servo wedge=913 track=5013 pos=-0.469
servo wedge=914 track=5014 pos=-0.259
servo wedge=915 track=5015 pos=+0.396
servo wedge=916 track=5016 pos=+0.321
servo wedge=917 track=5017 pos=-0.260
servo wedge=918 track=5018 pos=+0.211
servo wedge=919 track=5019 pos=+0.426
servo wedge=920 track=5020 pos=+0.015
servo wedge=921 track=5021 pos=-0.413
servo wedge=922 track=5022 pos=+0.010
servo wedge=923 track=5023 pos=-0.448
servo wedge=924 track=5024 pos=+0.461
servo wedge=925 track=5025 pos=+0.400
servo wedge=926 track=5026 pos=+0.073
servo wedge=927 track=5027 pos=-0.455
servo wedge=928 track=5028 pos=+0.440
servo wedge=929 track=5029 pos=+0.086
servo wedge=930 track=5030 pos=+0.020
servo wedge=931 track=5031 pos=-0.185
