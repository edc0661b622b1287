# The formatter holds m_servo until the third servo gate has passed, so that
# gate finds two results waiting and the demodulator cannot take its command.
# The command is taken once the first word leaves, after its wedge has
# passed, and its word carries its wedge number. A fourth command, after the
# others have played, is served normally.
channel density=2.0 snr=24 jitter=2% seed=207
servo wedge=600 track=4000 pos=+0.120
servo wedge=601 track=4007 pos=-0.210
servo wedge=602 track=4014 pos=+0.050
wait played
wait cycles=3000
servo wedge=603 track=4021 pos=-0.080
