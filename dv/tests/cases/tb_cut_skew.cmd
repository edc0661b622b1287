# Reads cut to one cycle or at preamble bit 8 with SKEW at 255 and at -256,
# the second reader lagging by as much on the medium. Each run is followed by
# a read of the same zone four cycles after the last fall or of the other
# zone 32 cycles after it. Both readers carry half of the equalizer seed.
channel density=2.0 snr=30 jitter=1% seed=713 data=713
zone 6 ratio=0.5 target=gpr3 budget=2 freeze=1 seed0=-0.0266,0.0578,-0.2287,0.25055,0.3308,-0.0857,-0.03975,0.00175,-0.0064,-0.00285,-0.00015,-0.00455 seed1=-0.0266,0.0578,-0.2287,0.25055,0.3308,-0.0857,-0.03975,0.00175,-0.0064,-0.00285,-0.00015,-0.00455
zone 8 ratio=0.75 target=gpr3 budget=2 freeze=1 seed0=-0.0266,0.0578,-0.2287,0.25055,0.3308,-0.0857,-0.03975,0.00175,-0.0064,-0.00285,-0.00015,-0.00455 seed1=-0.0266,0.0578,-0.2287,0.25055,0.3308,-0.0857,-0.03975,0.00175,-0.0064,-0.00285,-0.00015,-0.00455

# Reader 1 later by 255/64 baud
reg 0x058=0xff
channel skew=3.984375
cut short=3 zone=6 lba=6000
cut short=3 zone=6 next=8 lba=6010
cut run=1 bit=8 zone=6 lba=6020
cut run=1 bit=8 zone=6 next=8 lba=6030
cut short=3 zone=8 lba=6040
cut short=3 zone=8 next=6 lba=6050
cut run=1 bit=8 zone=8 lba=6060
cut run=1 bit=8 zone=8 next=6 lba=6070

# Reader 1 earlier by 4 baud
reg 0x058=0x100
channel skew=-4
cut short=3 zone=6 lba=6100
cut short=3 zone=6 next=8 lba=6110
cut run=1 bit=8 zone=6 lba=6120
cut run=1 bit=8 zone=6 next=8 lba=6130
cut short=3 zone=8 lba=6140
cut short=3 zone=8 next=6 lba=6150
cut run=1 bit=8 zone=8 lba=6160
cut run=1 bit=8 zone=8 next=6 lba=6170
