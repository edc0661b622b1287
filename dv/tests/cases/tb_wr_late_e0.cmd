# As tb_wr_lead_e0 with the first beat one cycle later, which faults
channel density=2.0 snr=24 jitter=2% seed=311 data=311
zone 4 ratio=0.9375 budget=1
late sector=0 lead=-18
write zone=4 count=1 lba=31000
expect lba=31000 ok=0 flags=0x100
