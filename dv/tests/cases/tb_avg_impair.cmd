# Keep and avg sectors with the read impairments: both sync marks erased
# (no decoder pass and no store step), SM1 erased and the sector aligned
# from SM2, an asperity in the data, a split sector and a read gate that
# drops in the data. The split keep read loses both marks of its first part,
# so it runs no decoder pass and its second part alone is swept. The channel
# is at 26 dB, where SM2 is found within its threshold in both builds.
channel density=2.0 snr=26 jitter=2% seed=409
zone 14 ratio=0.9375 target=gpr3 budget=3 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
asperity sector=0 start=96 len=1200 amp=6
read zone=14 count=1 lba=49000 keep
wait status
avg stat
asperity sector=0 start=96 len=1200 amp=6
read zone=14 count=1 lba=49000 avg
wait status
asperity sector=0 start=96 len=64 amp=6
burst sector=0 start=1300 len=35600 snr=17
read zone=14 count=1 lba=49100 keep
wait status
avg stat
asperity sector=0 start=96 len=64 amp=6
asperity sector=0 start=8000 len=300 amp=6
burst sector=0 start=1300 len=35600 snr=17
read zone=14 count=1 lba=49100 avg keep
wait status
avg stat
asperity sector=0 start=96 len=1200 amp=6 frag=0
burst sector=0 start=1300 len=22000 snr=17 frag=1
read zone=14 count=1 split=0@1874 lba=49200 keep
wait status
burst sector=0 start=1300 len=15000 snr=17 frag=0
burst sector=0 start=1300 len=22000 snr=17 frag=1
read zone=14 count=1 split=0@1874 lba=49200 avg keep
wait status
avg stat
gate drop sector=0 at=30000
burst sector=0 start=1300 len=35600 snr=17
read zone=14 count=1 lba=49300 keep
wait status
gate drop sector=0 at=34000
burst sector=0 start=1300 len=35600 snr=17
read zone=14 count=1 lba=49300 avg
wait status
avg stat
expect lba=49000 ok=0 flags=0x010 iter=0 user=0x00
expect lba=49000 ok=0 flags=0x010 iter=0 user=0x00
expect lba=49100 ok=0 flags=0x001 mask=0x3fb user=0x21
expect lba=49100 ok=0 flags=0x001 mask=0x3fb user=0x32
expect lba=49200 ok=0 flags=0x010 iter=0 user=0x20
expect lba=49200 ok=0 flags=0x000 mask=0x3fb user=0x32
expect lba=49300 ok=0 flags=0x002 mask=0x3fb user=0x21
expect lba=49300 ok=0 flags=0x002 mask=0x3fb user=0x12
