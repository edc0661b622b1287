# Small build. Hard sector 0 runs its first iterative pass when sector 1, of
# a read at step 4,236,686 (a ratio just below 0.99), takes the other slot.
# The allocation pulls sector 0's deadline in to the capturing sector's time
# less the release time (8,841 cycles at that step), which ends before the
# pass has presented all its groups, so the pass is cut at the detector's
# input. Sector 0 is released with the result of its first decoder pass and
# the forced flag.
channel density=2.0 snr=24 jitter=2% seed=246
zone 14 ratio=0.9375 target=gpr3 budget=3 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
zone 16 step=4236686 target=gpr3 budget=3 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
burst sector=0 start=3000 len=4000 snr=12
read zone=14 count=1 lba=46000
channel idle=6500
read zone=16 count=1 lba=46100
expect lba=46000 ok=2 flags=0x004 mask=0x004 iter=1
