# Kept reads of one sector at a low SNR fill the store to eight reads, the
# next finds it full, and a kept read of another LBA starts it again. The
# third read combines two reads, the fourth is forced after one pass, and the
# fifth and the fifteenth combine three and eight reads under a noise burst,
# so that they run more than one pass. The last read, kept and combined,
# fails under a heavier burst so that it is swept too.
channel density=2.0 snr=18.5 jitter=2% seed=4101
zone 14 ratio=0.9375 target=gpr3 budget=3 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
read zone=14 count=1 lba=500 keep
read zone=14 count=1 lba=500 keep
read zone=14 count=1 lba=500 avg
read zone=14 count=1 lba=500 keep
burst sector=0 start=2000 len=30000 snr=12
read zone=14 count=1 lba=500 avg
read zone=14 count=1 lba=500 keep
read zone=14 count=1 lba=500 keep
read zone=14 count=1 lba=500 keep
read zone=14 count=1 lba=500 keep
read zone=14 count=1 lba=500 keep
read zone=14 count=1 lba=500 keep
read zone=14 count=1 lba=500 keep
read zone=14 count=1 lba=500 keep
read zone=14 count=1 lba=500 keep
burst sector=0 start=2000 len=30000 snr=12
read zone=14 count=1 lba=500 avg
read zone=14 count=1 lba=500 keep
read zone=14 count=1 lba=501 keep
burst sector=0 start=2000 len=30000 snr=8
read zone=14 count=1 lba=501 avg keep
