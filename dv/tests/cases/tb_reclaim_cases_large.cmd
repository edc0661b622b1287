# One read of five sectors at ratio 0.9375 with its gates 45 bits ahead of
# each preamble: a whole sector (gate 0 to 4,953), three sectors cut in their
# preambles (gates 4,961 to 4,970, 4,974 to 4,997 and 5,013 to 5,025) and a
# whole sector from 5,042. The cut sectors leave every slot held, and the
# last whole sector must not be an overrun sector.
channel density=2.0 snr=30 jitter=1% seed=812 data=812 lead=45 gap=112
zone 5 ratio=0.9375 target=gpr3 budget=2 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
cut sequence=one zone=5 lba=9500 take=8 offset=-60 plan=whole,pre22,pre127@4,pre45@16,whole@17
