# Sizes of the reduced build that make pnr lays out and make synth times beside the full block
TQ_REDUCED_DEFINES := TQ_RANKS_PER_SUBCH=2 TQ_BANK_GROUPS=2 TQ_TENANTS=4
