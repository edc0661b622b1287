# The formatter holds m_rdata and m_stat from the start, so the two slots
# of the small build stay taken and split sector 2 finds none when its first
# part starts. Releases resume in that first part, and the long wedge after
# it (8,000 bits) lets a slot free up before the second part starts. The
# second part must be dropped with the first, and sector 3 takes a slot.
channel density=2.0 snr=24 jitter=2% seed=244 wedge=8000
zone 14 ratio=0.9375 target=gpr3 budget=3 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
overrun sector=2
read zone=14 count=4 split=2@1874 lba=44000
read zone=14 count=2 lba=44100
expect lba=44002 ok=0 flags=0x008 iter=0
expect lba=44003 ok=2 flags=0x000 mask=0x008
