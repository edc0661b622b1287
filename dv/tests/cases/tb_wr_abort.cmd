# A write whose gates stop after the first fragment of its split sector is
# aborted by firmware. The split sector and the two sectors after it report
# aborted once their beats are consumed. The next write is sent after those
# statuses, records only its own data, and is read back from the block's NRZ
# with the sectors written before the abort.
channel density=2.0 snr=30 jitter=1% seed=205 data=205
zone 14 ratio=0.9375 target=gpr3 budget=3 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
write zone=14 count=5 split=2@1874 lba=25000 stop=3
abort
wait status
write zone=14 count=2 lba=25100
read zone=14 count=2 lba=25100
read zone=14 count=2 lba=25000
expect lba=25002 ok=0 flags=0x080
expect lba=25003 ok=0 flags=0x080
expect lba=25004 ok=0 flags=0x080
