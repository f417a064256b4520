# the reset tree is buffered once placement is done, so reset paths are timed
# from clock tree synthesis on
unset_path_exceptions -from [get_ports rst]
