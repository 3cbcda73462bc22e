# CONSTRAINTS FROM THE CLOCK TREE ON
# Placement has buffered the reset net, and the ports can follow the tree.
# SDC_FILE is gone from the environment at this step, so the block's config
# names its constraints again in RJEC_SDC_FILE.
set ::tree_stage 1
read_sdc $::env(RJEC_SDC_FILE)
