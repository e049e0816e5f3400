# Reset timing after placement

# Drop the reset false path of the constraints. The reset tree is buffered by
# now, and the constraints written from here on time it as a data input.
unset_path_exceptions -from [get_ports rst_n]
