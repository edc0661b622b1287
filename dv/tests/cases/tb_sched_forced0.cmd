# Sector 1 is forced before its first decoder pass. With fifteen local
# iterations, hard sector 0 becomes ready for its final pass just before
# hard sector 1's first pass starts its write-out, so that pass is abandoned.
# Sector 0's final pass then holds the decoder past the point at which a
# first pass of sector 1 still fits before its deadline. The step gives a
# sector time of 4,897 cycles, which leaves sector 0's final pass room before
# its deadline and places sector 1 close enough behind, and sector 1's read
# gate falls 470 bits before its end, which brings its deadline about 60
# cycles earlier (large build only).
channel density=2.0 snr=24 jitter=2% seed=131
reg 0x05c=15
zone 14 ratio=0.9463 step=4432360 target=gpr3 budget=2 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
burst sector=0 start=3000 len=4000 snr=12
burst sector=1 start=3000 len=4000 snr=12
gate drop sector=1 at=36600
read zone=14 count=4 lba=31000
expect lba=31001 ok=0 flags=0x006 mask=0x3ff iter=0
