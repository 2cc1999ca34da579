# ============================================================================
# config_jx_group_table.mk : layout settings of the group table
# ============================================================================

# After global routing the output lk_ready[2] held with 22.4 ps to spare at
# BC. Detailed routing made its flop-to-port path 22 ps faster than the
# estimate, and it missed by 1.4 ps. Hold is repaired with 50 ps to spare.
export HOLD_SLACK_MARGIN = 50
