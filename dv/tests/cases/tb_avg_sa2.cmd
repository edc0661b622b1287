# Avg sectors that run three global iterations with the store holding one,
# three and eight reads of LBA 45000, so that every extrinsic column of their
# first two passes is compared with the scaled rule. The bursts deepen as
# reads are added, so that no combination converges early.
channel density=2.0 snr=24 jitter=2% seed=405
zone 14 ratio=0.9375 target=gpr3 budget=3 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
burst sector=0 start=1300 len=35600 snr=17
read zone=14 count=1 lba=45000 keep
wait status
burst sector=0 start=1300 len=35600 snr=17
read zone=14 count=1 lba=45000 avg
wait status
avg stat
burst sector=0 start=1300 len=35600 snr=14
read zone=14 count=1 lba=45000 keep
wait status
burst sector=0 start=1300 len=35600 snr=14
read zone=14 count=1 lba=45000 keep
wait status
burst sector=0 start=1300 len=35600 snr=14
read zone=14 count=1 lba=45000 avg
wait status
avg stat
burst sector=0 start=1300 len=35600 snr=11
read zone=14 count=1 lba=45000 keep
wait status
burst sector=0 start=1300 len=35600 snr=11
read zone=14 count=1 lba=45000 keep
wait status
burst sector=0 start=1300 len=35600 snr=11
read zone=14 count=1 lba=45000 keep
wait status
burst sector=0 start=1300 len=35600 snr=11
read zone=14 count=1 lba=45000 keep
wait status
burst sector=0 start=1300 len=35600 snr=11
read zone=14 count=1 lba=45000 keep
wait status
burst sector=0 start=1300 len=35600 snr=11
read zone=14 count=1 lba=45000 avg
wait status
avg stat
expect lba=45000 ok=0 flags=0x000 mask=0x0f8 user=0x21
expect lba=45000 ok=0 flags=0x000 mask=0x0f8 iter=3 user=0x12
expect lba=45000 ok=0 flags=0x000 mask=0x0f8 user=0x21
expect lba=45000 ok=0 flags=0x000 mask=0x0f8 user=0x21
expect lba=45000 ok=0 flags=0x000 mask=0x0f8 iter=3 user=0x14
expect lba=45000 ok=0 flags=0x000 mask=0x0f8 user=0x21
expect lba=45000 ok=0 flags=0x000 mask=0x0f8 user=0x21
expect lba=45000 ok=0 flags=0x000 mask=0x0f8 user=0x21
expect lba=45000 ok=0 flags=0x000 mask=0x0f8 user=0x21
expect lba=45000 ok=0 flags=0x000 mask=0x0f8 user=0x21
expect lba=45000 ok=0 flags=0x000 mask=0x0f8 iter=3 user=0x19
