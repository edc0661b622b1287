# Zone 14 is written again in the first sector of a read of that zone, with
# a second read of zone 14 waiting in the queue. The active read keeps the
# entry it took at dispatch (target gpr3, budget 3). The queued read and the
# read sent after the write take the new entry (target gpr2, budget 2).
channel density=2.0 snr=24 jitter=2% seed=236
zone 14 ratio=0.9375 target=gpr3 budget=3 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
read zone=14 count=3 lba=38000
read zone=14 count=2 lba=38100
wait cycles=2000
zone 14 ratio=0.9375 target=gpr2 budget=2 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091 queued=1
read zone=14 count=1 lba=38200
