# worst slack of each check at each corner, added to the finish metrics
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  foreach {check min_max} {setup max hold min} {
    set worst [expr {[sta::worst_slack_scene $scene $min_max] * 1e12}]
    set total [expr {[sta::total_negative_slack_scene_cmd $scene $min_max] * 1e12}]
    utl::metric_float "timing__${check}__ws__corner:$corner" $worst
    utl::metric_float "timing__${check}__tns__corner:$corner" $total
    puts "corner $corner $check worst [format %.1f $worst] tns [format %.1f $total]"
  }
}
