# A write aborted as in tb_wr_abort, with the next write sent at once after
# the abort, so that its first gate rises while the aborted sectors' beats are
# still being consumed. Commands taken after an abort run normally.
channel density=2.0 snr=30 jitter=1% seed=205 data=205
zone 14 ratio=0.9375 target=gpr3 budget=3 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
write zone=14 count=5 split=2@1874 lba=25000 stop=3
abort
write zone=14 count=2 lba=25100
read zone=14 count=2 lba=25100
expect lba=25002 ok=0 flags=0x080
expect lba=25003 ok=0 flags=0x080
expect lba=25004 ok=0 flags=0x080
