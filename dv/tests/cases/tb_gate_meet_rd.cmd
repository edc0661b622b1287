# Two sectors read with no servo command. The testbench raises wr_gate, and
# at the second fragment servo_gate too, at the edge where each read gate
# rises, then servo_gate with rd_gate or wr_gate with no command
# outstanding. The read takes its fragments as usual.
channel density=2.0 snr=24 jitter=2% seed=302
zone 14 ratio=0.9375 target=gpr3 budget=3 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
read zone=14 count=2 lba=34100
