# Reads of one sector whose read gate falls inside the preamble, each
# followed by a read at the same zone step or at another, and a read of three
# sectors each cut in its preamble. The testbench draws the cut, the spacing
# and the disk speed of every pair from the test's seed.
channel density=2.0 snr=30 jitter=1% seed=707 data=707
zone 5 ratio=0.9375 target=gpr3 budget=2 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
zone 6 ratio=0.5 target=gpr3 budget=2 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
cut pairs=16 zone=5 other=6 lba=5000
cut sectors=3 zone=5 other=6 lba=5100
