# No traffic: the testbench cuts APB accesses with resets of clk, and the zone
# load below then runs over APB
channel density=2.0 snr=24 jitter=2% seed=171
zone 14 ratio=0.9375 target=gpr3 budget=3 freeze=1
