# the reset tree has been buffered at placement, so its paths are timed from here to sign-off
unset_path_exceptions -from [get_ports rst_n]
