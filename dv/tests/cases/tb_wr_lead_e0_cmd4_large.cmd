# As tb_wr_lead_e0 with the command taken four cycles before the gate, the
# least the formatter rules allow
channel density=2.0 snr=24 jitter=2% seed=312 data=312 idle=48
zone 4 ratio=0.9375 budget=1
late sector=0 lead=-17 fault=0
write zone=4 count=1 lba=31100
expect lba=31100 ok=1 flags=0x000
