# Two sectors written with no servo command. The testbench raises rd_gate,
# and at the second fragment servo_gate too, at the edge where each write
# gate rises. The write takes its fragments as usual.
channel density=2.0 snr=24 jitter=2% seed=303 data=303
zone 14 ratio=0.9375 target=gpr3 budget=3 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
write zone=14 count=2 lba=34200
