# CONSTRAINTS FROM THE CLOCK TREE ON
# Placement has buffered the reset net, and the ports can follow the tree.
set ::tree_stage 1
read_sdc [file join [file dirname [info script]] rjec.sdc]
