# A split sector whose first fragment is cut with its second eight steps
# later, and whose second is cut too with the next sector's gate eight steps
# after that fall, while m_rdata is held and the sectors ahead take the
# other slots. The split sector gives its slot to the whole sector after it.
channel density=2.0 snr=30 jitter=1% seed=896 data=896
zone 14 ratio=0.9375 target=gpr3 budget=3 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
gate drop sector=1 at=3000 frag=0 next=8
gate drop sector=1 at=3000 frag=1 next=8
read zone=14 count=4 split=1@1874 lba=15400
expect lba=15401 ok=0 flags=0x008 iter=0 user=0x00
expect lba=15402 ok=1 flags=0x000
expect lba=15403 ok=1 flags=0x000
