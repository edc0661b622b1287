# A split sector whose second fragment is cut, with the next sector's gate
# eight steps after the fall, while m_rdata is held and the three sectors
# ahead take the other slots. The cut sector gives its slot up, and the
# whole sector after it is decoded.
channel density=2.0 snr=30 jitter=1% seed=811 data=811
zone 14 ratio=0.9375 target=gpr3 budget=3 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
gate drop sector=3 at=3000 frag=1 next=8
read zone=14 count=6 split=3@1874 lba=8100
expect lba=8103 ok=0 flags=0x008 iter=0 user=0x00
expect lba=8104 ok=1 flags=0x000
expect lba=8105 ok=1 flags=0x000
