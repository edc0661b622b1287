# A split sector whose second fragment is cut, with the next sector's gate
# eight steps after the fall, while m_rdata is held and the sector ahead
# takes the other slot. The cut sector gives its slot up, and the whole
# sector after it is decoded.
channel density=2.0 snr=30 jitter=1% seed=812 data=812
zone 14 ratio=0.9375 target=gpr3 budget=3 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
gate drop sector=1 at=3000 frag=1 next=8
read zone=14 count=4 split=1@1874 lba=8200
expect lba=8201 ok=0 flags=0x008 iter=0 user=0x00
expect lba=8202 ok=1 flags=0x000
expect lba=8203 ok=1 flags=0x000
