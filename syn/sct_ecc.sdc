# The SECDED encoder and decoder alone, from ports to ports, against the stage budget of the
# microarchitecture notes: about 250 ps for the decode after a macro read. No register bounds the
# codec, so a virtual clock times the paths, with no delay outside the ports.
set codec_budget 250

create_clock -name codec_clk -period $codec_budget
set_input_delay 0 -clock codec_clk [all_inputs]
set_output_delay 0 -clock codec_clk [all_outputs]
