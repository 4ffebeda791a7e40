# The reset net is buffered by now, so its release is timed from here on.
set reset_port [get_ports -quiet rst_ni]
if {[llength $reset_port] > 0} {
  unset_path_exceptions -from $reset_port
}
