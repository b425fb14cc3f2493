# READ AND ELABORATE
read_slang -Irtl -f rtl/kd_poll.f --top kd_top_poll
hierarchy -check -top kd_top_poll
proc

# LATCHES
log Latches:
select -list t:$dlatch t:$adlatch t:$dlatchsr %u %u %co:+[Q] w:* %i
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr

# LOOPS AND DRIVERS
# read_slang already flattens, and flatten is kept so that a loop through a submodule port is seen either way.
flatten
check -assert
