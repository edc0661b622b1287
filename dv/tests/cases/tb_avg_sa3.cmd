# Four kept reads of LBA 46000, the second ended by forced termination: it
# comes behind failing sectors that hold the iterative detector and is
# followed at once by more that fill the buffer. Every sweep's store columns
# are compared with the model.
channel density=2.0 snr=24 jitter=2% seed=406
zone 14 ratio=0.9375 target=gpr3 budget=3 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
burst sector=0 start=1300 len=35600 snr=17
read zone=14 count=1 lba=46000 keep
wait status
avg stat
burst sector=0 start=2000 len=8000 snr=10
burst sector=1 start=2000 len=8000 snr=10
burst sector=2 start=2000 len=8000 snr=10
read zone=14 count=3 lba=46050
burst sector=0 start=1300 len=35600 snr=17
read zone=14 count=1 lba=46000 keep
burst sector=0 start=2000 len=8000 snr=10
burst sector=1 start=2000 len=8000 snr=10
burst sector=2 start=2000 len=8000 snr=10
burst sector=3 start=2000 len=8000 snr=10
read zone=14 count=4 lba=46100
wait status
avg stat
burst sector=0 start=1300 len=35600 snr=17
read zone=14 count=1 lba=46000 keep
wait status
avg stat
burst sector=0 start=1300 len=35600 snr=17
read zone=14 count=1 lba=46000 keep
wait status
avg stat
expect lba=46000 ok=0 flags=0x000 mask=0x0f8 user=0x21
expect lba=46000 ok=0 flags=0x004 mask=0x004 user=0x21
expect lba=46000 ok=0 flags=0x000 mask=0x0f8 user=0x21
expect lba=46000 ok=0 flags=0x000 mask=0x0f8 user=0x21
