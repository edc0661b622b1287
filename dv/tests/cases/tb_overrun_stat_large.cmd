# The formatter holds m_stat alone from the start. Sectors 0 and 1 fill the
# two-word status queue and free their slots, sectors 2 to 5 keep the four
# slots of the large build, and sectors 6 and 7 find none at their capture
# start. The read after it runs normally once m_stat is released.
channel density=2.0 snr=24 jitter=2% seed=237
zone 14 ratio=0.9375 target=gpr3 budget=3 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
overrun sector=6
overrun sector=7
read zone=14 count=8 lba=39000
read zone=14 count=2 lba=39100
expect lba=39005 ok=2 flags=0x000 mask=0x008
expect lba=39006 ok=0 flags=0x008 iter=0
expect lba=39007 ok=0 flags=0x008 iter=0
