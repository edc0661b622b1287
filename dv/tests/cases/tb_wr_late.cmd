# Write data one cycle later than the specification allows: sector 3 ends
# with a write fault, and the sectors around it are written normally
channel density=2.0 snr=24 jitter=2% seed=204 data=204
zone 14 ratio=0.9375 target=gpr3 budget=3 freeze=1
late sector=3 lead=-18
write zone=14 count=5 lba=22000
expect lba=22003 ok=0 flags=0x100
