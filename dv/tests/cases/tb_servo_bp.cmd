# Random backpressure on m_servo over back-to-back wedges
channel density=2.0 snr=24 jitter=2% seed=204
servo wedge=500 track=3000 pos=+0.310
servo wedge=501 track=3007 pos=-0.329
servo wedge=502 track=3014 pos=+0.410
servo wedge=503 track=3021 pos=-0.236
servo wedge=504 track=3028 pos=-0.238
servo wedge=505 track=3035 pos=+0.111
servo wedge=506 track=3042 pos=+0.264
servo wedge=507 track=3049 pos=-0.159
servo wedge=508 track=3056 pos=-0.246
servo wedge=509 track=3063 pos=-0.033
servo wedge=510 track=3070 pos=+0.064
servo wedge=511 track=3077 pos=-0.043
servo wedge=512 track=3084 pos=-0.023
servo wedge=513 track=3091 pos=-0.217
servo wedge=514 track=3098 pos=-0.354
servo wedge=515 track=3105 pos=+0.419
servo wedge=516 track=3112 pos=-0.125
servo wedge=517 track=3119 pos=+0.020
servo wedge=518 track=3126 pos=-0.287
servo wedge=519 track=3133 pos=+0.159
