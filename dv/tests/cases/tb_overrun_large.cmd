# The formatter holds m_rdata and m_stat from the start, so the four slots
# of the large build stay taken and sectors 4 and 5 find none at their
# capture start. The read after it runs normally once releases resume.
channel density=2.0 snr=24 jitter=2% seed=231
zone 14 ratio=0.9375 target=gpr3 budget=3 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
overrun sector=4
overrun sector=5
read zone=14 count=6 lba=33000
read zone=14 count=2 lba=33100
expect lba=33004 ok=0 flags=0x008 iter=0
expect lba=33005 ok=0 flags=0x008 iter=0
