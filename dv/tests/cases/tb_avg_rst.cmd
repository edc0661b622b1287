# Kept reads of LBA 50000 and an avg read of it, cut by a reset of clk in a
# sweep or in a combining decoder pass
channel density=2.0 snr=24 jitter=2% seed=411
zone 14 ratio=0.9375 target=gpr3 budget=3 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
burst sector=0 start=1300 len=35600 snr=17
read zone=14 count=1 lba=50000 keep
wait status
burst sector=0 start=1300 len=35600 snr=17
read zone=14 count=1 lba=50000 keep
wait status
burst sector=0 start=1300 len=35600 snr=17
read zone=14 count=1 lba=50000 avg
wait status
