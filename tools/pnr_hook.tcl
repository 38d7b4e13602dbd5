# The port clock of the constraints takes the latency of the built clock tree, so that ports are
# timed like paths between two flops of one tree. laypnr keeps it aligned through later steps.
align_virtual_clocks -follow
