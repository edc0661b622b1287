# A normal read of 32 sectors between a kept read and its avg retry: every
# normal sector reports a zero m_stat_tuser, and the retry still combines
# the kept read
channel density=2.0 snr=24 jitter=2% seed=413
zone 14 ratio=0.9375 target=gpr3 budget=3 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
burst sector=0 start=1300 len=35600 snr=17
read zone=14 count=1 lba=51000 keep
wait status
read zone=14 count=32 lba=51100
burst sector=0 start=1300 len=35600 snr=17
read zone=14 count=1 lba=51000 avg keep
wait status
avg stat
