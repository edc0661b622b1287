# A sector that fails every single read under a noise burst over its data,
# retried with keep and then with avg and keep until the combination
# converges at the fourth read, which empties the store
channel density=2.0 snr=24 jitter=2% seed=401
zone 14 ratio=0.9375 target=gpr3 budget=3 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
burst sector=0 start=1300 len=35600 snr=16.5
read zone=14 count=1 lba=41000 keep
wait status
burst sector=0 start=1300 len=35600 snr=16.5
read zone=14 count=1 lba=41000 avg keep
wait status
burst sector=0 start=1300 len=35600 snr=16.5
read zone=14 count=1 lba=41000 avg keep
wait status
burst sector=0 start=1300 len=35600 snr=16.5
read zone=14 count=1 lba=41000 avg keep
wait status
avg stat
expect lba=41000 ok=0 flags=0x000 mask=0x0f8 user=0x21
expect lba=41000 ok=0 flags=0x000 mask=0x0f8 user=0x32
expect lba=41000 ok=0 flags=0x000 mask=0x0f8 user=0x33
expect lba=41000 ok=1 flags=0x000 mask=0x0f8 user=0x14
