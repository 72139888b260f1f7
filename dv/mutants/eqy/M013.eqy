# the element setup of the post-FFT unit, original against the mutant whose default valid is set
# The SMT strategy is used because the SAT strategy also passes a set valid in the case's own
# default branch, a change that is not equivalent.
[gold]
read_slang rtl/pkg/hoh_pkg.sv rtl/post/hoh_post_pkg.sv rtl/post/hoh_post_setup.sv --top hoh_post_setup
prep -top hoh_post_setup

[gate]
read_slang rtl/pkg/hoh_pkg.sv rtl/post/hoh_post_pkg.sv @MUTANT@ --top hoh_post_setup
prep -top hoh_post_setup

[strategy sby]
use sby
depth 4
engine smtbmc yices
