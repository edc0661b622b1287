# Eight failing keep reads fill the store with LBA 43000, a ninth finds it
# full and leaves it unchanged, and an avg read then combines nine reads. An
# avg read after the fifth combines six, with a shift of three.
channel density=2.0 snr=24 jitter=2% seed=403
zone 14 ratio=0.9375 target=gpr3 budget=3 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
burst sector=0 start=1300 len=35600 snr=17
read zone=14 count=1 lba=43000 keep
wait status
burst sector=0 start=1300 len=35600 snr=17
read zone=14 count=1 lba=43000 keep
wait status
burst sector=0 start=1300 len=35600 snr=17
read zone=14 count=1 lba=43000 keep
wait status
burst sector=0 start=1300 len=35600 snr=17
read zone=14 count=1 lba=43000 keep
wait status
burst sector=0 start=1300 len=35600 snr=17
read zone=14 count=1 lba=43000 keep
wait status
burst sector=0 start=1300 len=35600 snr=17
read zone=14 count=1 lba=43000 avg
wait status
burst sector=0 start=1300 len=35600 snr=17
read zone=14 count=1 lba=43000 keep
wait status
burst sector=0 start=1300 len=35600 snr=17
read zone=14 count=1 lba=43000 keep
wait status
burst sector=0 start=1300 len=35600 snr=17
read zone=14 count=1 lba=43000 keep
wait status
burst sector=0 start=1300 len=35600 snr=17
read zone=14 count=1 lba=43000 keep
wait status
avg stat
burst sector=0 start=1300 len=35600 snr=17
read zone=14 count=1 lba=43000 avg
wait status
avg stat
expect lba=43000 ok=0 flags=0x000 mask=0x0f8 user=0x21
expect lba=43000 ok=0 flags=0x000 mask=0x0f8 user=0x21
expect lba=43000 ok=0 flags=0x000 mask=0x0f8 user=0x21
expect lba=43000 ok=0 flags=0x000 mask=0x0f8 user=0x21
expect lba=43000 ok=0 flags=0x000 mask=0x0f8 user=0x21
expect lba=43000 ok=2 flags=0x000 mask=0x0f8 user=0x16
expect lba=43000 ok=0 flags=0x000 mask=0x0f8 user=0x21
expect lba=43000 ok=0 flags=0x000 mask=0x0f8 user=0x21
expect lba=43000 ok=0 flags=0x000 mask=0x0f8 user=0x21
expect lba=43000 ok=0 flags=0x000 mask=0x0f8 user=0x41
expect lba=43000 ok=1 flags=0x000 mask=0x0f8 user=0x19
