# A keep read cut 64 bits into its preamble, so that it finds no sync mark
# and is final once its capture ends, and a read 2,000 cycles after the fall,
# while m_rdata is held and the sectors ahead take the other slots. The
# final keep sector keeps its slot, and the new sector is overrun.
channel density=2.0 snr=30 jitter=1% seed=891 data=891
zone 14 ratio=0.9375 target=gpr3 budget=3 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
read zone=14 count=3 lba=13000
gate drop sector=0 at=64 next=2000
read zone=14 count=1 lba=13100 keep
read zone=14 count=1 lba=13200
expect lba=13100 ok=0 flags=0x010 mask=0x018 iter=0
expect lba=13200 ok=0 flags=0x008 iter=0 user=0x00
