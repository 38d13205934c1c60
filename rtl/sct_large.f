pkg/sct_cfg_large.sv
-F sct_files.f
-F sct_macros.f
