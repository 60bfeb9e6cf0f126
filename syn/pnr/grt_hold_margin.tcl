# Hold margin after global routing

# Raise the hold margin of the repair that follows global routing, because
# detailed routing takes more hold slack than the margin of the earlier repairs.
puts "grt: hold margin $::env(THY_GRT_HOLD_MARGIN) ps"
set ::env(HOLD_SLACK_MARGIN) $::env(THY_GRT_HOLD_MARGIN)
