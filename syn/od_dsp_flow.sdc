# Entry constraints of the whole design for the flow (SDC_FILE of syn/npu and syn/sensor): they
# read syn/od_dsp.sdc, the block's constraints, after defining the collection command it uses
# where the timer lacks one. OpenSTA has no remove_from_collection; this one returns the objects
# of the first list whose names are not in the second, a bus port also matching its bits.
if {[info commands remove_from_collection] eq ""} {
  proc remove_from_collection {objects remove} {
    set drop [dict create]
    foreach obj $remove {
      dict set drop [get_full_name $obj] 1
    }
    set kept {}
    foreach obj $objects {
      set name [get_full_name $obj]
      regsub {\[[0-9]+\]$} $name {} bus
      if {![dict exists $drop $name] && ![dict exists $drop $bus]} {
        lappend kept $obj
      }
    }
    return $kept
  }
}

source $::env(OD_DSP_SDC)
