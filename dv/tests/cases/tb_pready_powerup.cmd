# Power-up with no traffic: the testbench checks pready from the fall of
# presetn to the first pclk edge, then the zone load below runs over APB.
channel density=2.0 snr=24 jitter=2% seed=242
zone 14 ratio=0.9375 target=gpr3 budget=3 freeze=1
