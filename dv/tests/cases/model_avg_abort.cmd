# A kept read, then keep and avg reads of one sector that aborts end before
# their gates, the first alone and two queued, an avg read of the kept LBA,
# and a plain read aborted the same way
channel density=2.0 snr=18.5 jitter=2% seed=4401
zone 14 ratio=0.9375 target=gpr3 budget=3 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
read zone=14 count=1 lba=800 keep
read zone=14 count=1 lba=800 keep stop=0
abort
read zone=14 count=1 lba=800 avg stop=0
read zone=14 count=1 lba=800 avg keep stop=0
abort
read zone=14 count=1 lba=800 avg
read zone=14 count=1 lba=801 stop=0
abort
