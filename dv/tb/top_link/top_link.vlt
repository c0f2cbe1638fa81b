`verilator_config

// Keep the bench module's tasks and functions out of line. Inlined, every
// test's tasks were copied into the one initial process, which became a
// single C++ function of 18.8 MB that one compiler process took over half an
// hour on. Note that the inline command on a task is the one that marks it
// not to be inlined here (no_inline on a task is refused as unsupported).
inline -module "tb_top_link" -function "*"

// The link partners, the PHY lane models and the latency monitor keep their
// tasks out of line too. Inlined, the clocked block of each of the four
// partners became one C++ function of 7.5 MB, which can't be split. The
// monitor's clocked block is still one function of 4 MB, the longest of the
// build, because its flit key function is inlined despite the last line.
inline -module "tro_link_partner_bfm" -function "*"
inline -module "tro_phy_lane_bfm" -function "*"
inline -module "tro_partner_rx_lanes" -function "*"
inline -module "tro_fast_path_mon" -function "*"

// Out of line, a bench task reaches the bench's own variables and the BFMs by
// hierarchy, and its arguments become C++ names, which are renamed where they
// clash with C++ words. Both draw warnings.
lint_off -rule IMPURE -file "*dv/tb/top_link/*"
lint_off -rule SYMRSVDWORD -file "*dv/tb/top_link/*"
lint_off -rule IMPURE -file "*dv/bfm/*"
lint_off -rule SYMRSVDWORD -file "*dv/bfm/*"

// The soft decoders' eight line units are verilated and compiled once, as a
// block of their own. The path slices stay in line, because the RAM checkers
// bound inside them reach the bench's reset by hierarchy.
hier_block -module "tro_sd_siso"

// The closure tests mix cycle counts (longint) with int settings
lint_off -rule WIDTHEXPAND -file "*dv/tb/top_link/top_link_closure.svh"
