# Eight sectors on a disk 0.5% fast, the first under a noise burst that takes
# its full budget. The younger sectors wait behind it in release order until
# one takes the last free slot and pulls its deadline in. The next whole
# sector must find that slot free.
channel density=2.0 snr=24 jitter=2% offset=0.5% seed=861 data=861
zone 14 ratio=0.9375 target=gpr3 budget=3 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
burst sector=0 start=3000 len=4000 snr=12
read zone=14 count=8 lba=12000
expect lba=12001 ok=1 flags=0x000
expect lba=12002 ok=1 flags=0x000
expect lba=12003 ok=1 flags=0x000
expect lba=12004 ok=1 flags=0x000
expect lba=12005 ok=1 flags=0x000
expect lba=12006 ok=1 flags=0x000
expect lba=12007 ok=1 flags=0x000
