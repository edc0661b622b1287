# A write aborted as in tb_wr_abort, with the next write command sent at once
# after the abort. Its first gate keeps the formatter rule: the idle span
# ahead of it (12,000 bits, about 1,600 cycles) lets the aborted sectors'
# beats be consumed and their statuses leave first. The testbench checks
# both orders (+need_abort_rule).
channel density=2.0 snr=30 jitter=1% seed=205 data=205
zone 14 ratio=0.9375 target=gpr3 budget=3 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
write zone=14 count=5 split=2@1874 lba=25000 stop=3
abort
channel idle=12000
write zone=14 count=2 lba=25100
channel idle=256
read zone=14 count=2 lba=25100
read zone=14 count=2 lba=25000
expect lba=25002 ok=0 flags=0x080
expect lba=25003 ok=0 flags=0x080
expect lba=25004 ok=0 flags=0x080
