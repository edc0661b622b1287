# The fourth sector's read gate falls 3,000 bits into it and firmware aborts
# the read there, while m_rdata is held and the sectors ahead take the other
# slots. A read taken eight cycles before its first gate follows at once,
# takes the cut sector's slot and is decoded.
channel density=2.0 snr=30 jitter=1% seed=821 data=821
zone 14 ratio=0.9375 target=gpr3 budget=3 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
gate drop sector=3 at=3000
read zone=14 count=6 lba=8500 stop=4
abort
read zone=14 count=2 lba=8600 take=8
expect lba=8503 ok=0 flags=0x008 iter=0 user=0x00
expect lba=8504 ok=0 flags=0x080 iter=0 user=0x00
expect lba=8505 ok=0 flags=0x080 iter=0 user=0x00
expect lba=8600 ok=1 flags=0x000
expect lba=8601 ok=1 flags=0x000
