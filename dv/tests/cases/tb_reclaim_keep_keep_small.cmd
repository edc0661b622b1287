# A keep read cut 3,000 bits into its sector, displaced at once by a keep
# read that fails under a noise burst, while m_rdata is held and the sectors
# ahead take the other slots. The new keep sector takes the staging region
# and is swept into the store, which an avg retry of its LBA then uses.
channel density=2.0 snr=24 jitter=2% seed=894 data=894
zone 14 ratio=0.9375 target=gpr3 budget=3 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
read zone=14 count=1 lba=14400
gate drop sector=0 at=3000 next=8
overrun sector=0
read zone=14 count=1 lba=14500 keep
burst sector=0 start=1300 len=35600 snr=16.5
read zone=14 count=1 lba=14600 keep
wait status
burst sector=0 start=1300 len=35600 snr=16.5
read zone=14 count=1 lba=14600 avg keep
wait status
avg stat
expect lba=14500 ok=0 flags=0x008 iter=0 user=0x00
expect lba=14600 ok=0 flags=0x000 mask=0x0f8 user=0x21
