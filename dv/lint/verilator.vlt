`verilator_config

// Every module includes the shared parameter files whole and uses only part of them.
lint_off -rule UNUSEDPARAM -file "*rtl/include/*.vh" -match "*"
// Every unit takes the same build parameters, and the per-channel units need neither.
lint_off -rule UNUSEDPARAM -file "*rtl/mlg_*.v" -match "*'NUM_CHANNELS'*"

// Pixel bits 15:12 carry no data.
lint_off -rule UNUSEDSIGNAL -file "*rtl/mlg_ingest.v" -match "*pix_tdata*"
// Tile counts of 1 to 64 need six bits in the position counters, and 64 wraps to zero there.
lint_off -rule UNUSEDSIGNAL -file "*rtl/mlg_ingest.v" -match "*_tiles*"
// The scorer reads only the novelty and trigger fields of the frame settings.
lint_off -rule UNUSEDSIGNAL -file "*rtl/mlg_scorer.v" -match "*lrn_out_cfg*"
// Bank rows are summed at the width of the largest build, and smaller builds keep the low bits.
lint_off -rule UNUSEDSIGNAL -file "*rtl/mlg_learn.v" -match "*'sum'*"
// Record flag bits 5:4 are reserved.
lint_off -rule UNUSEDSIGNAL -file "*rtl/mlg_packet_buffer.v" -match "*tlm_rec_in*"
// APB strobes and protection are ignored by the register file, as specified.
lint_off -rule UNUSEDSIGNAL -file "*rtl/mlg_host.v" -match "*apb_pstrb*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mlg_host.v" -match "*apb_pprot*"
// The window counts beats from AWLEN, so WLAST carries nothing new.
lint_off -rule UNUSEDSIGNAL -file "*rtl/mlg_host.v" -match "*axi_wlast*"
// The packet unit counts the ring words it wrote itself, and its checker
// compares them with the packer's word count.
lint_off -rule UNUSEDSIGNAL -file "*rtl/mlg_cmp_packet.v" -match "*pck_end_words*"
// The compressor's APB strobes and protection are ignored, as specified.
lint_off -rule UNUSEDSIGNAL -file "*rtl/mlg_cmp_host.v" -match "*apb_pstrb*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mlg_cmp_host.v" -match "*apb_pprot*"
// No compressor register is wider than 24 bits.
lint_off -rule UNUSEDSIGNAL -file "*rtl/mlg_cmp_host.v" -match "*apb_pwdata*"
// The router's APB strobes and protection are ignored, as specified.
lint_off -rule UNUSEDSIGNAL -file "*rtl/mlg_rtr_host.v" -match "*apb_pstrb*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mlg_rtr_host.v" -match "*apb_pprot*"
// Destination bits above the build's outputs are ignored at the route lookup.
lint_off -rule UNUSEDSIGNAL -file "*rtl/mlg_rtr_ingest.v" -match "*cfg_default_route*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mlg_rtr_ingest.v" -match "*cfg_route_dest*"
// A router output reports the single errors of the words it reads before they
// enter its buffer, so the correction at the buffer head is not reported again.
lint_off -rule UNUSEDSIGNAL -file "*rtl/mlg_rtr_output.v" -match "*out_head_corrected*"
