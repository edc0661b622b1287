# One sector of zone 4 with PCOMP at reset, its first beat taken 17 cycles
# after the first edge that samples its write gate high
channel density=2.0 snr=24 jitter=2% seed=311 data=311
zone 4 ratio=0.9375 budget=1
late sector=0 lead=-17 fault=0
write zone=4 count=1 lba=31000
expect lba=31000 ok=1 flags=0x000
