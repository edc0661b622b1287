# A split sector whose first fragment is cut and whose second comes after
# the wedge, while m_rdata is held and the sector ahead takes the other
# slot. It spans more than its sector time, so the next sector finds no
# slot and is the overrun one.
channel density=2.0 snr=30 jitter=1% seed=814 data=814
zone 14 ratio=0.9375 target=gpr3 budget=3 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
gate drop sector=1 at=3000 frag=0
read zone=14 count=4 split=1@1874 lba=8400
expect lba=8401 ok=2 flags=0x002 mask=0x00a
expect lba=8402 ok=0 flags=0x008 iter=0 user=0x00
expect lba=8403 ok=1 flags=0x000
