# A kept read of LBA 610 that converges empties the store that a failed one
# had filled. Then three kept reads of LBA 600, a rewrite of the sector with
# new data right behind the third, and an averaged read of the new data at a
# high SNR.
channel density=2.0 snr=18.5 jitter=2% seed=4201
zone 14 ratio=0.9375 target=gpr3 budget=3 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
read zone=14 count=1 lba=610 keep
channel snr=24
read zone=14 count=1 lba=610 keep
channel snr=18.5
read zone=14 count=1 lba=600 keep
read zone=14 count=1 lba=600 keep
read zone=14 count=1 lba=600 keep
channel snr=24 data=77
write zone=14 count=1 lba=600
read zone=14 count=1 lba=600 avg
