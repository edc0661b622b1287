# Small build. Sector 1 comes 16,000 bits after hard sector 0, so that it is
# allocated after sector 0's iterative pass has started, and its read gate
# falls at bit 12,000, so that it is ready and gets its first pass while that
# iterative pass runs. A full-length sector 1 would end its capture only after
# sector 0's iterations. Sectors 2 and 3 converge at their first pass.
channel density=2.0 snr=24 jitter=2% gap=16000 wedge=16000 seed=123
zone 14 ratio=0.9375 target=gpr3 budget=3 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
burst sector=0 start=3000 len=4000 snr=12
gate drop sector=1 at=12000
read zone=14 count=4 lba=23000
expect lba=23001 ok=2 flags=0x002 mask=0x3fa
expect lba=23002 ok=1 flags=0x000 mask=0x3ff iter=1
expect lba=23003 ok=1 flags=0x000 mask=0x3ff iter=1
