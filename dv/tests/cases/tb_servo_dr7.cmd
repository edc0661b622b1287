# A servo command behind a full read and write queue. Eight reads are
# outstanding when the servo command is offered. It must be taken at once
# and served at the next servo gate, in the wedge window after sector 0 of
# the first read.
channel density=2.0 snr=24 jitter=2% seed=205 wedges=1
zone 14 ratio=0.9375 target=gpr3 budget=3 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
read zone=14 count=2 lba=20000
read zone=14 count=1 lba=20010
read zone=14 count=1 lba=20020
read zone=14 count=1 lba=20030
read zone=14 count=1 lba=20040
read zone=14 count=1 lba=20050
read zone=14 count=1 lba=20060
read zone=14 count=1 lba=20070
servo wedge=700 track=2047 pos=0.2
