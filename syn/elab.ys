# ELABORATION
# The Makefile reads the build's file list and sets the top before this script runs.
proc

# LATCHES
log Latches:
select -list t:$dlatch t:$adlatch t:$dlatchsr %u %u %co:+[Q] w:* %i
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr

# LOOPS AND DRIVERS
# read_slang already flattens, and flatten is kept so that a loop through a submodule port is seen either way.
flatten
check -assert
