# The formatter holds m_stat alone from the start. Sectors 0 and 1 fill the
# two-word status queue and free their slots, sectors 2 and 3 keep the two
# slots of the small build, and sectors 4 and 5 find none at their capture
# start. The read after it runs normally once m_stat is released.
channel density=2.0 snr=24 jitter=2% seed=238
zone 14 ratio=0.9375 target=gpr3 budget=3 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
overrun sector=4
overrun sector=5
read zone=14 count=6 lba=39200
read zone=14 count=2 lba=39300
expect lba=39203 ok=2 flags=0x000 mask=0x008
expect lba=39204 ok=0 flags=0x008 iter=0
expect lba=39205 ok=0 flags=0x008 iter=0
