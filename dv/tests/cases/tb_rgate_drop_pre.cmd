# The first sector's read gate falls 64 bits into its preamble and the command
# is aborted after that fragment. A read of a zone with another step follows,
# taken four cycles before its first gate, which comes at least 32 cycles
# after the fall. The next fragment starts while the estimate of the cut
# fragment may still be in computation.
channel density=2.0 snr=30 jitter=1% seed=505 data=505
zone 5 ratio=0.9375 target=gpr3 budget=2 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
zone 6 ratio=0.5 target=gpr3 budget=2 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
gate drop sector=0 at=64
read zone=5 count=2 lba=5000 stop=1
abort
read zone=6 count=1 lba=6000 take=4
expect lba=6000 ok=1 flags=0x000
