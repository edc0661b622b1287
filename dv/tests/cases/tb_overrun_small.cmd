# The formatter holds m_rdata and m_stat from the start, so the two slots
# of the small build stay taken and sectors 2 and 3 find none at their
# capture start. The read after it runs normally once releases resume.
channel density=2.0 snr=24 jitter=2% seed=232
zone 14 ratio=0.9375 target=gpr3 budget=3 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
overrun sector=2
overrun sector=3
read zone=14 count=4 lba=34000
read zone=14 count=2 lba=34100
expect lba=34002 ok=0 flags=0x008 iter=0
expect lba=34003 ok=0 flags=0x008 iter=0
