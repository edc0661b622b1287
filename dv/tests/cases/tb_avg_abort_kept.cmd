# A kept read, then keep and avg reads of the same sector that aborts end
# before their gates: one alone, and three queued behind a read that an abort
# stops after its first sector. A later avg read still finds one read in the
# store, and a kept read of it adds the second.
channel density=2.0 snr=24 jitter=2% seed=430
zone 14 ratio=0.9375 target=gpr3 budget=3 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
burst sector=0 start=1300 len=35600 snr=17
read zone=14 count=1 lba=49900 keep
wait status
avg stat
read zone=14 count=1 lba=49900 keep stop=0
abort
wait status
avg stat
read zone=14 count=2 lba=49500 stop=1
read zone=14 count=1 lba=49900 keep stop=0
read zone=14 count=1 lba=49900 avg stop=0
read zone=14 count=1 lba=49900 avg keep stop=0
abort
wait status
avg stat
burst sector=0 start=1300 len=35600 snr=17
read zone=14 count=1 lba=49900 avg keep
wait status
avg stat
expect lba=49900 ok=0 flags=0x000 mask=0x0f8 user=0x21
expect lba=49900 ok=0 flags=0x080 iter=0 user=0x00
expect lba=49501 ok=0 flags=0x080 iter=0 user=0x00
expect lba=49900 ok=0 flags=0x080 iter=0 user=0x00
expect lba=49900 ok=0 flags=0x080 iter=0 user=0x00
expect lba=49900 ok=0 flags=0x080 iter=0 user=0x00
expect lba=49900 ok=0 flags=0x000 mask=0x0f8 user=0x32
