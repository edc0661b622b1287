# A wedge recorded without its address mark between two good wedges. The
# mark-missing word is still produced, and the next wedge is read normally.
channel density=2.0 snr=24 jitter=2% seed=202
servo wedge=300 track=77 pos=0.1
servo wedge=301 track=78 pos=-0.2 mark=off
servo wedge=302 track=79 pos=0.05
servo wedge=303 track=80 pos=0 shift=40
servo wedge=304 track=81 pos=0.3
