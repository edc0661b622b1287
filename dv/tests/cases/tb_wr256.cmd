# A write of 256 sectors, the largest count, with its last sector split at
# the largest offset and a precompensation table with every code in use.
# Every NRZ word and code of the 257 fragments is compared with the model.
channel density=2.0 snr=24 jitter=2% seed=241 data=241
zone 14 ratio=0.9375 target=gpr3 budget=3 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
precomp table=0,1,2,3
write zone=14 count=256 split=255@4352 lba=40000
