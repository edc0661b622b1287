# Reads of one sector of zone 5 taken 4 to 40 cycles before their first
# gate, with the disk 0.5% fast. Each read follows a write of zone 6 that
# is aborted before its gate, so the read path's zone port holds step
# 8,388,608 when the read is taken. The sector is written by the block and
# read back from its NRZ without noise, and every read must return it.
channel density=2.0 noise=off offset=0.5% seed=253 data=253
zone 5 ratio=0.9375 target=gpr3 budget=2 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
zone 6 ratio=0.5 target=gpr3 budget=3 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
write zone=5 count=1 lba=51400
write zone=6 count=1 lba=51500 stop=0
abort
wait status
wait cycles=200
read zone=5 count=1 lba=51400 take=4
write zone=6 count=1 lba=51500 stop=0
abort
wait status
wait cycles=200
read zone=5 count=1 lba=51400 take=5
write zone=6 count=1 lba=51500 stop=0
abort
wait status
wait cycles=200
read zone=5 count=1 lba=51400 take=8
write zone=6 count=1 lba=51500 stop=0
abort
wait status
wait cycles=200
read zone=5 count=1 lba=51400 take=12
write zone=6 count=1 lba=51500 stop=0
abort
wait status
wait cycles=200
read zone=5 count=1 lba=51400 take=16
write zone=6 count=1 lba=51500 stop=0
abort
wait status
wait cycles=200
read zone=5 count=1 lba=51400 take=20
write zone=6 count=1 lba=51500 stop=0
abort
wait status
wait cycles=200
read zone=5 count=1 lba=51400 take=24
write zone=6 count=1 lba=51500 stop=0
abort
wait status
wait cycles=200
read zone=5 count=1 lba=51400 take=25
write zone=6 count=1 lba=51500 stop=0
abort
wait status
wait cycles=200
read zone=5 count=1 lba=51400 take=26
write zone=6 count=1 lba=51500 stop=0
abort
wait status
wait cycles=200
read zone=5 count=1 lba=51400 take=32
write zone=6 count=1 lba=51500 stop=0
abort
wait status
wait cycles=200
read zone=5 count=1 lba=51400 take=40
expect lba=51400 ok=1 flags=0x000
expect lba=51400 ok=1 flags=0x000
expect lba=51400 ok=1 flags=0x000
expect lba=51400 ok=1 flags=0x000
expect lba=51400 ok=1 flags=0x000
expect lba=51400 ok=1 flags=0x000
expect lba=51400 ok=1 flags=0x000
expect lba=51400 ok=1 flags=0x000
expect lba=51400 ok=1 flags=0x000
expect lba=51400 ok=1 flags=0x000
expect lba=51400 ok=1 flags=0x000
expect lba=51500 ok=0 flags=0x080
expect lba=51500 ok=0 flags=0x080
expect lba=51500 ok=0 flags=0x080
expect lba=51500 ok=0 flags=0x080
expect lba=51500 ok=0 flags=0x080
expect lba=51500 ok=0 flags=0x080
expect lba=51500 ok=0 flags=0x080
expect lba=51500 ok=0 flags=0x080
expect lba=51500 ok=0 flags=0x080
expect lba=51500 ok=0 flags=0x080
expect lba=51500 ok=0 flags=0x080
