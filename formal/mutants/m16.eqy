# Both designs start from their own reset state, which is all that the row changes
[gold]
read_slang -DSYNTHESIS gold/cbd_pkg.sv gold/cbd_clock_gate.sv gold/cbd_allocator.sv --top cbd_allocator
prep -top cbd_allocator
sim -clock clk_i -clock free_clk_i -resetn rst_ni -rstlen 2 -n 1 -w

[gate]
read_slang -DSYNTHESIS gate/cbd_pkg.sv gate/cbd_clock_gate.sv gate/cbd_allocator.sv --top cbd_allocator
prep -top cbd_allocator
sim -clock clk_i -clock free_clk_i -resetn rst_ni -rstlen 2 -n 1 -w

# free_hit_q differs until the first lookup loads it, and its one reader, the apply state, is
# entered only from a lookup. It is therefore no match point, and neither is the state machine,
# so that every partition reading free_hit_q holds both copies of that machine.
[match *]
gold-nomatch free_hit_q
gold-nomatch state_q
gold-nomatch state_d

# Whole nets, which keeps the partitions few
[collect *]
join *

# Induction first, except on the three widest partitions and on slow_hits. The two copies of
# slow_hits are the same adders and compares, which induction left open at the one-hour limit and
# the PDR strategy proves in about a second. Induction on the screen table's next state ran for
# over half an hour without a result.
[strategy sat]
use sat
depth 5
noapply cbd_allocator.tones_d
noapply cbd_allocator.screens_d
noapply cbd_allocator.match
noapply cbd_allocator.slow_hits

# Sequential correspondence and PDR on what induction leaves undecided. Both sides start from
# reset, so the X model is left off.
[strategy pdr]
use sby
xprop off
engine abc dc2; scorr; pdr
