# Reads taken 4 cycles before their first gate at once after a write of
# their own zone entry that changes its step from 8,388,608 (ratio 0.5) to
# 4,473,924 (ratio 0.9375). Each read follows a write of zone 6 that is
# aborted before its gate, so the zone port holds step 8,388,608 when the
# read is taken. The sector is written by the block and read back from its
# NRZ without noise at disk speeds of -0.5%, 0 and +0.5%.
channel density=2.0 noise=off seed=271 data=271
zone 5 ratio=0.9375 target=gpr3 budget=2 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
zone 6 ratio=0.5 target=gpr3 budget=3 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
write zone=5 count=1 lba=52200
channel density=2.0 noise=off offset=-0.5% seed=272 data=271
zone 5 ratio=0.5 target=gpr3 budget=2 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
write zone=6 count=1 lba=52300 stop=0
abort
wait status
wait cycles=200
zone 5 ratio=0.9375 target=gpr3 budget=2 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
read zone=5 count=1 lba=52200 take=4
channel density=2.0 noise=off offset=0 seed=273 data=271
zone 5 ratio=0.5 target=gpr3 budget=2 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
write zone=6 count=1 lba=52300 stop=0
abort
wait status
wait cycles=200
zone 5 ratio=0.9375 target=gpr3 budget=2 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
read zone=5 count=1 lba=52200 take=4
channel density=2.0 noise=off offset=0.5% seed=274 data=271
zone 5 ratio=0.5 target=gpr3 budget=2 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
write zone=6 count=1 lba=52300 stop=0
abort
wait status
wait cycles=200
zone 5 ratio=0.9375 target=gpr3 budget=2 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
read zone=5 count=1 lba=52200 take=4
expect lba=52200 ok=1 flags=0x000
expect lba=52200 ok=1 flags=0x000
expect lba=52200 ok=1 flags=0x000
expect lba=52300 ok=0 flags=0x080
expect lba=52300 ok=0 flags=0x080
expect lba=52300 ok=0 flags=0x080
