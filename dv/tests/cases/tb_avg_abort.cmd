# A kept read, a read ended by a firmware abort after its first sector, keep
# and avg reads of two sectors (illegal), and an avg retry of the kept read,
# which still finds its read in the store
channel density=2.0 snr=24 jitter=2% seed=410
zone 14 ratio=0.9375 target=gpr3 budget=3 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
burst sector=0 start=1300 len=35600 snr=17
read zone=14 count=1 lba=49900 keep
wait status
read zone=14 count=3 lba=49500 stop=1
abort
wait status
read zone=14 count=2 lba=49600 keep
read zone=14 count=2 lba=49700 avg
read zone=14 count=2 lba=49800 avg keep
burst sector=0 start=1300 len=35600 snr=17
read zone=14 count=1 lba=49900 avg keep
wait status
avg stat
expect lba=49900 ok=0 flags=0x000 mask=0x0f8 user=0x21
expect lba=49501 ok=0 flags=0x080 iter=0 user=0x00
expect lba=49502 ok=0 flags=0x080 iter=0 user=0x00
expect lba=49600 ok=0 flags=0x040 iter=0 user=0x00
expect lba=49601 ok=0 flags=0x040 iter=0 user=0x00
expect lba=49700 ok=0 flags=0x040 iter=0 user=0x00
expect lba=49701 ok=0 flags=0x040 iter=0 user=0x00
expect lba=49800 ok=0 flags=0x040 iter=0 user=0x00
expect lba=49801 ok=0 flags=0x040 iter=0 user=0x00
expect lba=49900 ok=0 flags=0x000 mask=0x0f8 user=0x32
