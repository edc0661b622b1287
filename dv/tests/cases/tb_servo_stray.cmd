# Servo gates with no servo command waiting, one ahead of a read and one after
# everything has played, are ignored and counted in ERR_GATE. A servo command
# sent after the read is served normally.
channel density=2.0 snr=24 jitter=2% seed=208
zone 14 ratio=0.9375 target=gpr3 budget=3 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
read zone=14 count=2 lba=32000
wait status
servo wedge=610 track=4100 pos=+0.150
