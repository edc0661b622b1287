# Low-confidence track IDs. The gain is doubled and the threshold set to 12,
# so that a reader on its track decides with confidence. A reader half way
# between tracks 1023 and 1024 reads the two Gray codes, which differ in
# one bit, at equal weight. An asperity over the Gray field weakens other
# dibits. SV_FMT: GAIN 32, CONF_THR 12, PERIOD 1, GRAY_BITS 16.
channel density=2.0 snr=24 jitter=2% seed=203
reg 0x078=0x200c0110
servo wedge=400 track=1023 pos=0
servo wedge=401 track=1023 pos=0.5
servo wedge=402 track=1023 pos=0.48
servo wedge=403 track=512 pos=-0.5
servo wedge=404 track=600 pos=0 ta=480,160,3.0
servo wedge=405 track=601 pos=-0.1
