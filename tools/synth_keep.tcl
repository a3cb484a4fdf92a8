# gatesyn, sourced by --orfs before the design is linked: the kept modules are proved one at a
# time without the stages of the whole core as hints, so every register keeps the name and the
# value of the text, and synthesize leaves out the rewrites that are hardest to prove
set_register_policy keep
