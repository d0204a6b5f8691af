# =============================================================================
# elab.ys : structural checks of the elaborated design
# =============================================================================

hierarchy -check

# Undriven variables
# The reader ties a variable that nothing drives to x through a buffer, so
# such buffers are turned into free inputs and then counted.
setundef -anyseq t:$buf
select -assert-none t:$anyseq

# Processes and hierarchy
proc
flatten

# Latches, initial values, loops and conflicting drivers
check -assert -nolatches -noinit
