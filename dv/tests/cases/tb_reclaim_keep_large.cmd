# A keep read cut 3,000 bits into its sector, and a read whose gate follows
# the fall at once, while m_rdata is held and the sectors ahead take the
# other slots. The keep sector is displaced before it can be swept and adds
# nothing to the store, so an avg retry of its LBA finds the store empty.
channel density=2.0 snr=30 jitter=1% seed=831 data=831
zone 14 ratio=0.9375 target=gpr3 budget=3 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
read zone=14 count=3 lba=9000
gate drop sector=0 at=3000 next=8
overrun sector=0
read zone=14 count=1 lba=9100 keep
read zone=14 count=1 lba=9200
wait status
read zone=14 count=1 lba=9100 avg
wait status
avg stat
expect lba=9100 ok=0 flags=0x008 iter=0 user=0x00
expect lba=9200 ok=1 flags=0x000
expect lba=9100 ok=1 flags=0x000 user=0x01
