# RESET TREE
# Placement has buffered the synchronized reset by now. The exceptions that
# kept it out of timing are taken back, and the constraints are read again with
# reset_tree_built set, so that they return only those that still apply.
unset_path_exceptions -to [all_registers -async_pins]
unset_path_exceptions -from [get_ports rst_n]
set ::reset_tree_built 1
read_sdc [file join [file dirname [info script]] .. shr_attn.sdc]
