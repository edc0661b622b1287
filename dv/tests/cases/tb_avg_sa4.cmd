# A keep read K, an avg read A of the same sector and a normal read N1 back
# to back, with m_rdata held for 5,000 cycles from K's first beat. K's sweep
# does not wait for its release, so A combines both reads and converges
# within its bound while the release is held. A's own read has a milder
# burst, because A starts only one sector time before its deadline.
channel density=2.0 snr=24 jitter=2% seed=407
zone 14 ratio=0.9375 target=gpr3 budget=3 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
burst sector=0 start=1300 len=35600 snr=17
read zone=14 count=1 lba=47000 keep
burst sector=0 start=1300 len=35600 snr=21
read zone=14 count=1 lba=47000 avg
read zone=14 count=1 lba=47100
wait status
avg stat
expect lba=47000 ok=0 flags=0x000 mask=0x0f8 user=0x21
expect lba=47000 ok=1 flags=0x000 mask=0x0fc user=0x12
expect lba=47100 ok=1 flags=0x000 mask=0x0f8 user=0x00
