# An avg read cut 3,000 bits into its sector, a write of the same LBA cut
# 3,000 bits in, and a read whose gate follows that fall, while m_rdata is
# held and the sectors ahead take the other slots. The write's event marks
# the avg sector, which keeps its slot, and the new read is overrun. The
# serializer takes every word, as the faulted write drops m_nrz_valid.
channel density=2.0 snr=30 jitter=1% seed=897 data=897
zone 14 ratio=0.9375 target=gpr3 budget=3 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
read zone=14 count=3 lba=16000
gate drop sector=0 at=3000 next=8
read zone=14 count=1 lba=16100 avg
gate drop sector=0 at=3000 next=8
write zone=14 count=1 lba=16100
read zone=14 count=1 lba=16200
expect lba=16100 ok=0 flags=0x002 mask=0x00a
expect lba=16200 ok=0 flags=0x008 iter=0 user=0x00
