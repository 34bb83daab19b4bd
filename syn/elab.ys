# Elaboration check, run after read_slang has read one build and the Makefile
# has run hierarchy, proc and flatten

# Undefined mux inputs are the process's don't-cares, not missing drivers
opt_expr -mux_undef
opt_clean

# Latches, logic loops, conflicting drivers, undriven nets
check -assert -nolatches

# A variable that nothing drives reads as an undefined constant. Some cells
# carry undefined bits that mean nothing: the unused clock of an asynchronous
# read port, the padding of an indexed read past the end of an array, and the
# unwritten bits of a partial write. Those are zeroed first.
setundef -zero t:$memrd_v2 t:$bmux t:$shiftx t:$bwmux
setundef -anyseq
select -set undriven t:$anyseq %co:+[Y] %co t:$anyseq %d
tee -a /dev/stderr select -list @undriven w:* %i w:$* %d
tee -a /dev/stderr printattrs @undriven c:* %i
select -assert-none t:$anyseq

tee -o /dev/null stat
