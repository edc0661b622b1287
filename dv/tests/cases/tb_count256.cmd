# A read of 256 sectors, the largest count, whose gates stop after three
# sectors. The abort fails the other 253 in order with zero data beats, and
# the next read runs normally.
channel density=2.0 snr=24 jitter=2% seed=234
zone 14 ratio=0.9375 target=gpr3 budget=3 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
read zone=14 count=256 lba=36000 stop=3
abort
wait status
read zone=14 count=2 lba=36300
expect lba=36002 ok=2 flags=0x000 mask=0x080
expect lba=36003 ok=0 flags=0x080 iter=0
expect lba=36255 ok=0 flags=0x080 iter=0
