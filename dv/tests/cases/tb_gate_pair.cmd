# One sector read, after which the testbench raises rd_gate and wr_gate
# together, then with servo_gate as well, with no command outstanding. Each
# rise is counted in ERR_GATE.
channel density=2.0 snr=24 jitter=2% seed=304
zone 14 ratio=0.9375 target=gpr3 budget=3 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
read zone=14 count=1 lba=34000
