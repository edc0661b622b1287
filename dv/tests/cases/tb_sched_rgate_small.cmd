# Small build. The read gate falls early in sector 2, at bit 4,000, while
# hard sector 1's first decoder pass still runs. Sector 2 takes the last free
# slot at its start, so sector 1 gets no later pass, and a drop as late as the
# large build's (bit 20,000) comes after that pass has ended.
channel density=2.0 snr=24 jitter=2% seed=127
zone 14 ratio=0.9375 target=gpr3 budget=3 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
burst sector=0 start=3000 len=4000 snr=12
burst sector=1 start=3000 len=4000 snr=12
gate drop sector=2 at=4000
read zone=14 count=4 lba=27000
expect lba=27002 ok=2 flags=0x002 mask=0x3fa
expect lba=27003 ok=1 flags=0x000 mask=0x3ff iter=1
