`verilator_config

// Keep the bench module's tasks and functions out of line. Inlined, every
// test's tasks were copied into the one initial process, which became a
// single C++ function of 18.8 MB that one compiler process took over half an
// hour on. Note that the inline command on a task is the one that marks it
// not to be inlined here (no_inline on a task is refused as unsupported).
inline -module "tb_top_link" -function "*"

// Out of line, a bench task reaches the bench's own variables and the BFMs by
// hierarchy, and its arguments become C++ names, which are renamed where they
// clash with C++ words. Both draw warnings.
lint_off -rule IMPURE -file "*dv/tb/top_link/*"
lint_off -rule SYMRSVDWORD -file "*dv/tb/top_link/*"

// The soft decoders' eight line units are verilated and compiled once, as a
// block of their own. The path slices stay in line, because the RAM checkers
// bound inside them reach the bench's reset by hierarchy.
hier_block -module "tro_sd_siso"

// The closure tests mix cycle counts (longint) with int settings
lint_off -rule WIDTHEXPAND -file "*dv/tb/top_link/top_link_closure.svh"
