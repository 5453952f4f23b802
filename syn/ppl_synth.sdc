source [file join [file dirname [info script]] ppl.sdc]

# rst_n reaches every flop unbuffered until placement builds its tree, so only data pins are timed here
set_false_path -from [get_ports rst_n]
