# Unbounded proof that the miter's outputs never differ. The reset input is
# free, so every reset sequence is covered. Signal correspondence merges the
# registers that are provably equal before PDR runs on the rest.
[options]
mode prove

[engines]
abc scorr; pdr

[script]
read_rtlil miter.il
hierarchy -top miter

[files]
miter.il
