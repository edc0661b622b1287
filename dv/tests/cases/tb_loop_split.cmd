# Sectors written by the block, one of them split by a servo wedge, and read
# back through the channel model from the block's own NRZ words, with the
# precompensation codes applied as transition shifts
channel density=2.0 snr=30 jitter=1% precomp=0.04 seed=203 data=203
zone 14 ratio=0.9375 target=gpr3 budget=3 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
precomp table=0,1,2,3
write zone=14 count=4 split=2@1874 lba=21000
read zone=14 count=4 split=2@1874 lba=21000
