# As tb_wr_lead_e0 with the command taken some 500 cycles (1,000 in the small
# build) before the gate
channel density=2.0 snr=24 jitter=2% seed=313 data=313 idle=4000
zone 4 ratio=0.9375 budget=1
late sector=0 lead=-17 fault=0
write zone=4 count=1 lba=31200
expect lba=31200 ok=1 flags=0x000
