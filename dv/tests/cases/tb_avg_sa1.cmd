# Keep reads of LBA 44000 fill the store, the sector is rewritten with new
# data, and an avg read at high SNR must return the new data decoded alone.
# The write's status is among the outcomes expected for the LBA.
channel density=2.0 snr=24 jitter=2% seed=404 data=404
zone 14 ratio=0.9375 target=gpr3 budget=3 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
burst sector=0 start=1300 len=35600 snr=17
read zone=14 count=1 lba=44000 keep
wait status
burst sector=0 start=1300 len=35600 snr=17
read zone=14 count=1 lba=44000 keep
wait status
burst sector=0 start=1300 len=35600 snr=17
read zone=14 count=1 lba=44000 keep
wait status
avg stat
channel density=2.0 snr=30 jitter=1% seed=414 data=414
write zone=14 count=1 lba=44000
wait status
avg stat
read zone=14 count=1 lba=44000 avg
wait status
avg stat
expect lba=44000 ok=0 flags=0x000 mask=0x0f8 user=0x21
expect lba=44000 ok=0 flags=0x000 mask=0x0f8 user=0x21
expect lba=44000 ok=0 flags=0x000 mask=0x0f8 user=0x21
expect lba=44000 ok=1 flags=0x000 mask=0x0f8 user=0x00
expect lba=44000 ok=1 flags=0x000 mask=0x0f8 user=0x01
