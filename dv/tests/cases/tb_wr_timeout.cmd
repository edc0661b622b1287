# A write whose gates stop after its second sector is ended by the
# next-fragment timeout. The next write, sent after the timeout, records only
# its own data, which is read back from the block's NRZ.
channel density=2.0 snr=30 jitter=1% seed=206 data=206
zone 14 ratio=0.9375 target=gpr3 budget=3 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
reg 0x018=3000
write zone=14 count=4 lba=26000 stop=2
wait played
wait cycles=4000
reg 0x018=0
write zone=14 count=2 lba=26100
read zone=14 count=2 lba=26100
expect lba=26002 ok=0 flags=0x080
expect lba=26003 ok=0 flags=0x080
