# Store rules one at a time: avg with the store empty, a keep read that adds
# LBA 42100, avg of another LBA with that store, keep of a sector that
# converges with another LBA in the store and with its own, and two keep reads
# back to back, the second finding the staging region busy
channel density=2.0 snr=24 jitter=2% seed=402
zone 14 ratio=0.9375 target=gpr3 budget=3 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
read zone=14 count=1 lba=42000 avg
wait status
avg stat
burst sector=0 start=1300 len=35600 snr=17
read zone=14 count=1 lba=42100 keep
wait status
avg stat
read zone=14 count=1 lba=42000 avg
read zone=14 count=1 lba=42200 keep
wait status
avg stat
read zone=14 count=1 lba=42100 keep
wait status
avg stat
burst sector=0 start=1300 len=35600 snr=17
read zone=14 count=1 lba=42300 keep
burst sector=0 start=1300 len=35600 snr=17
read zone=14 count=1 lba=42400 keep
wait status
avg stat
expect lba=42000 ok=1 flags=0x000 mask=0x0f8 user=0x01
expect lba=42100 ok=0 flags=0x000 mask=0x0f8 user=0x21
expect lba=42000 ok=1 flags=0x000 mask=0x0f8 user=0x01
expect lba=42200 ok=1 flags=0x000 mask=0x0f8 user=0x01
expect lba=42100 ok=1 flags=0x000 mask=0x0f8 user=0x01
expect lba=42300 ok=0 flags=0x000 mask=0x0f8 user=0x21
expect lba=42400 ok=0 flags=0x000 mask=0x0f8 user=0x81
