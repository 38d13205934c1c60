pkg/sct_cfg_small.sv
-F sct_files.f
-F sct_macros.f
