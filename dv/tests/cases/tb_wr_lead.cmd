# Write data at the latest the specification allows: the first beat of
# sector 3 is taken 17 cycles after wr_gate is first sampled high for it
channel density=2.0 snr=24 jitter=2% seed=204 data=204
zone 14 ratio=0.9375 target=gpr3 budget=3 freeze=1
late sector=3 lead=-17 fault=0
write zone=14 count=5 lba=22000
