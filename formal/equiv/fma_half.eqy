# One 16-bit datapath of the FMA against a copy with one mutated line.

[gold]
read_slang --top sct_fma_half rtl/pkg/sct_cfg_small.sv rtl/pkg/sct_pkg.sv rtl/fma/sct_fp_pkg.sv rtl/fma/sct_fma_half.sv
prep -top sct_fma_half
flatten

[gate]
read_slang --top sct_fma_half rtl/pkg/sct_cfg_small.sv rtl/pkg/sct_pkg.sv rtl/fma/sct_fp_pkg.sv @GATE@
prep -top sct_fma_half
flatten

[strategy sat]
use sat
depth 5
