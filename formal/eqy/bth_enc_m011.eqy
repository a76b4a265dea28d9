# Mutant M011 of bth_enc against the unchanged encoder

# Run from a copy of the tree whose rtl/ holds the mutant and whose gold/ links the
# unchanged rtl/. Both designs start from the state that one reset cycle leaves.
[gold]
read_slang -D SYNTHESIS --top bth_enc gold/pkg/bth_pkg.sv gold/pkg/bth_gf_tables_pkg.sv gold/pkg/bth_gf_pkg.sv gold/common/bth_gf_mul.sv gold/common/bth_fifo.sv gold/enc/bth_enc.sv
prep -top bth_enc
flatten
memory_map
opt -fast
sim -clock i_clk -resetn i_rst_n -rstlen 1 -n 1 -w

[gate]
read_slang -D SYNTHESIS --top bth_enc rtl/pkg/bth_pkg.sv rtl/pkg/bth_gf_tables_pkg.sv rtl/pkg/bth_gf_pkg.sv rtl/common/bth_gf_mul.sv rtl/common/bth_fifo.sv rtl/enc/bth_enc.sv
prep -top bth_enc
flatten
memory_map
opt -fast
sim -clock i_clk -resetn i_rst_n -rstlen 1 -n 1 -w

# Match ports, registers and multiplier operands. The state and the step
# counter stay unmatched, so that each proof carries both and can find the invariant that
# the counters agree whenever a generator build is under way.
[match *]
nodefault
gold-nomatch state_r
gold-nomatch gen_left_r
gold-match i_*
gold-match o_*
gold-match *_r
gold-match scalar
gold-match product
gold-match acc_product

[collect *]
join *

# Merge the registers that induction shows equal before PDR, which otherwise can take
# many minutes on the generator lanes
[strategy pdr]
use sby
engine abc scorr; pdr
