# The formatter holds m_servo until the fourth servo gate has passed. The
# third gate finds two results waiting, so its command waits, and the fourth
# gate comes while it still waits: that gate is ignored and counted in
# ERR_GATE, and the fourth command stays queued until the testbench raises
# one more servo gate after the others have played.
channel density=2.0 snr=24 jitter=2% seed=211
servo wedge=620 track=4200 pos=+0.100
servo wedge=621 track=4207 pos=-0.150
servo wedge=622 track=4214 pos=+0.200
servo wedge=623 track=4221 pos=-0.050
