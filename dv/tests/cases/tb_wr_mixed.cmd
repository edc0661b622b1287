# Reads and writes interleaved, with the status words in command order
channel density=2.0 snr=24 jitter=2% seed=208 data=208
zone 14 ratio=0.9375 target=gpr3 budget=3 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
read zone=14 count=2 lba=28000
write zone=14 count=3 split=1@600 lba=28100
read zone=14 count=2 split=0@1000 lba=28200
write zone=14 count=1 lba=28300
read zone=14 count=1 lba=28100
write zone=14 count=2 lba=28400
