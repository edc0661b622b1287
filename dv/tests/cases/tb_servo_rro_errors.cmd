# Parity errors in the read value, the write value and both, an erased RRO
# mark, and a wedge with no RRO field, each followed by ordinary wedges
channel density=2.0 snr=24 jitter=2% seed=224
reg 0x090=0x04b00c01
servo wedge=900 track=40 pos=0 rro=123,-456
servo wedge=901 track=41 pos=0.1 rro=-789,1011 rro_parity=read
servo wedge=902 track=42 pos=-0.1 rro=1213,-1415
servo wedge=903 track=43 pos=0.2 rro=-1617,1819 rro_parity=write
servo wedge=904 track=44 pos=0 rro=2021,-2022
servo wedge=905 track=45 pos=-0.2 rro=-2023,2024 rro_parity=both
servo wedge=906 track=46 pos=0.05 rro=0,0
servo wedge=907 track=47 pos=0.1 rro=-1,-1 rro_mark=erased
servo wedge=908 track=48 pos=-0.05 rro=64,-64
servo wedge=909 track=49 pos=0.15
servo wedge=910 track=50 pos=0 rro=31,-32
servo wedge=911 track=51 pos=0.1 rro=-5,5 rro_parity=read rro_mark=erased
servo wedge=912 track=52 pos=-0.1 rro=6,-6
