# The second sector's read gate falls 3,000 bits into it and firmware aborts
# the read there, while m_rdata is held and the sector ahead takes the other
# slot. A read taken eight cycles before its first gate follows at once,
# takes the cut sector's slot and is decoded.
channel density=2.0 snr=30 jitter=1% seed=822 data=822
zone 14 ratio=0.9375 target=gpr3 budget=3 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
gate drop sector=1 at=3000
read zone=14 count=4 lba=8700 stop=2
abort
read zone=14 count=2 lba=8800 take=8
expect lba=8701 ok=0 flags=0x008 iter=0 user=0x00
expect lba=8702 ok=0 flags=0x080 iter=0 user=0x00
expect lba=8703 ok=0 flags=0x080 iter=0 user=0x00
expect lba=8800 ok=1 flags=0x000
expect lba=8801 ok=1 flags=0x000
