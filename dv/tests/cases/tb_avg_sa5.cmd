# Firmware clears of the store: one written in the middle of a sweep, held
# until the sweep ends, a second written while it is pending, one written
# between two passes of an avg sector that combines the store, held until
# that sector is final, and one with the store idle
channel density=2.0 snr=24 jitter=2% seed=408
zone 14 ratio=0.9375 target=gpr3 budget=3 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
burst sector=0 start=1300 len=35600 snr=17
read zone=14 count=1 lba=48000 keep
wait status
burst sector=0 start=1300 len=35600 snr=17
read zone=14 count=1 lba=48000 keep
avg clear
avg clear
wait status
avg stat
burst sector=0 start=1300 len=35600 snr=17
read zone=14 count=1 lba=48000 keep
wait status
burst sector=0 start=1300 len=35600 snr=17
read zone=14 count=1 lba=48000 keep
wait status
burst sector=0 start=1300 len=35600 snr=17
read zone=14 count=1 lba=48000 avg
avg clear
avg stat
wait status
avg stat
burst sector=0 start=1300 len=35600 snr=17
read zone=14 count=1 lba=48000 keep
wait status
avg stat
avg clear
avg stat
expect lba=48000 ok=0 flags=0x000 mask=0x0f8 user=0x21
expect lba=48000 ok=0 flags=0x000 mask=0x0f8 user=0x21
expect lba=48000 ok=0 flags=0x000 mask=0x0f8 user=0x21
expect lba=48000 ok=0 flags=0x000 mask=0x0f8 user=0x21
expect lba=48000 ok=2 flags=0x000 mask=0x0f8 user=0x13
expect lba=48000 ok=0 flags=0x000 mask=0x0f8 user=0x21
