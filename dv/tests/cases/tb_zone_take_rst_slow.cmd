# Reads of one sector of zone 5 taken 4 to 40 cycles before their first
# gate, with the disk 0.5% slow. Each read is the first command after a
# reset of clk, so the read path's zone port holds the default entry (step
# 8,388,608) when the read is taken. The first part reads the sector at the
# channel's idle span. The sector is read without noise, and every read
# must return it.
channel density=2.0 noise=off offset=-0.5% seed=261 data=261
zone 5 ratio=0.9375 target=gpr3 budget=2 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
read zone=5 count=1 lba=51600
expect lba=51600 ok=1 flags=0x000
reset clk
channel density=2.0 noise=off offset=-0.5% seed=265 data=261
zone 5 ratio=0.9375 target=gpr3 budget=2 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
wait cycles=200
read zone=5 count=1 lba=51600 take=4
expect lba=51600 ok=1 flags=0x000
reset clk
channel density=2.0 noise=off offset=-0.5% seed=266 data=261
zone 5 ratio=0.9375 target=gpr3 budget=2 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
wait cycles=200
read zone=5 count=1 lba=51600 take=5
expect lba=51600 ok=1 flags=0x000
reset clk
channel density=2.0 noise=off offset=-0.5% seed=269 data=261
zone 5 ratio=0.9375 target=gpr3 budget=2 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
wait cycles=200
read zone=5 count=1 lba=51600 take=8
expect lba=51600 ok=1 flags=0x000
reset clk
channel density=2.0 noise=off offset=-0.5% seed=273 data=261
zone 5 ratio=0.9375 target=gpr3 budget=2 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
wait cycles=200
read zone=5 count=1 lba=51600 take=12
expect lba=51600 ok=1 flags=0x000
reset clk
channel density=2.0 noise=off offset=-0.5% seed=277 data=261
zone 5 ratio=0.9375 target=gpr3 budget=2 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
wait cycles=200
read zone=5 count=1 lba=51600 take=16
expect lba=51600 ok=1 flags=0x000
reset clk
channel density=2.0 noise=off offset=-0.5% seed=281 data=261
zone 5 ratio=0.9375 target=gpr3 budget=2 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
wait cycles=200
read zone=5 count=1 lba=51600 take=20
expect lba=51600 ok=1 flags=0x000
reset clk
channel density=2.0 noise=off offset=-0.5% seed=285 data=261
zone 5 ratio=0.9375 target=gpr3 budget=2 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
wait cycles=200
read zone=5 count=1 lba=51600 take=24
expect lba=51600 ok=1 flags=0x000
reset clk
channel density=2.0 noise=off offset=-0.5% seed=286 data=261
zone 5 ratio=0.9375 target=gpr3 budget=2 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
wait cycles=200
read zone=5 count=1 lba=51600 take=25
expect lba=51600 ok=1 flags=0x000
reset clk
channel density=2.0 noise=off offset=-0.5% seed=287 data=261
zone 5 ratio=0.9375 target=gpr3 budget=2 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
wait cycles=200
read zone=5 count=1 lba=51600 take=26
expect lba=51600 ok=1 flags=0x000
reset clk
channel density=2.0 noise=off offset=-0.5% seed=293 data=261
zone 5 ratio=0.9375 target=gpr3 budget=2 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
wait cycles=200
read zone=5 count=1 lba=51600 take=32
expect lba=51600 ok=1 flags=0x000
reset clk
channel density=2.0 noise=off offset=-0.5% seed=301 data=261
zone 5 ratio=0.9375 target=gpr3 budget=2 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
wait cycles=200
read zone=5 count=1 lba=51600 take=40
expect lba=51600 ok=1 flags=0x000
