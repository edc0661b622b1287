# Low-confidence track IDs. The gain and the mark threshold are doubled and
# the confidence limit set to 12 (SV_SAM: THRESHOLD 4800; SV_FMT: GAIN 32,
# CONF_THR 12, PERIOD 1, GRAY_BITS 16). A reader half way between two tracks
# reads their Gray codes, which differ in one bit, at equal weight, and an
# asperity over the Gray field weakens other dibits. The readers on their
# tracks decide with confidence. The registers are written ahead of every
# servo command, because the block applies a write at once and the model
# from the next command of the script.
channel density=2.0 snr=24 jitter=2% seed=203
reg 0x070=0x12c046f8
reg 0x078=0x200c0110
servo wedge=400 track=1023 pos=0
servo wedge=401 track=1023 pos=0.5
servo wedge=402 track=1023 pos=0.48
servo wedge=403 track=512 pos=-0.5
servo wedge=404 track=600 pos=0 ta=480,160,3.0
servo wedge=405 track=601 pos=-0.1
servo wedge=406 track=2000 pos=0.05
servo wedge=407 track=2001 pos=-0.15
