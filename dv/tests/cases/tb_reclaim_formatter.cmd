# Cut and whole sectors while the formatter takes m_rdata in one cycle of
# ten, so that slots stay allocated and sectors overrun or are displaced as
# the slot account finds. A whole sector is never displaced.
channel density=2.0 snr=30 jitter=1% seed=871 data=871
zone 14 ratio=0.9375 target=gpr3 budget=3 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
gate drop sector=1 at=2700 next=48
gate drop sector=2 at=3400 next=88
gate drop sector=5 at=5500 next=208
gate drop sector=6 at=6200 next=248
gate drop sector=9 at=8300 next=368
gate drop sector=12 at=10400 next=488
gate drop sector=13 at=11100 next=528
read zone=14 count=16 lba=12500
