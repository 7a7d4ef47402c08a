# Report groups of the synthesis reports, in the order in which a name is matched.
# Each entry holds the group, the patterns of the cell names that make up its area and
# at whose registers its paths end (levels joined by dots), and whether paths that start
# at those registers count too.

set report_groups {
  {link               {*.u_down_pipe.* *.u_up_pipe.* *.u_win_down_pipe.* *.u_win_up_pipe.*} 1}
  {sequencer          {*.u_sequencer.*} 0}
  {address_generator  {*.u_addr_gen.*} 0}
  {issue              {*.u_issue.*} 0}
  {data_generator     {*.u_write_data.* *.u_expect.*} 0}
  {compare            {*.u_compare.*} 0}
  {fail_fifo          {*.u_fail_fifo.*} 0}
  {lane               {*.u_lane.*} 0}
  {codec              {*.u_collar.g_code.*} 0}
  {collar             {*.u_collar.*} 0}
  {analyzer           {*.u_bira.*} 0}
  {repair_segment     {*.u_repair_seg.*} 0}
  {wrapper            {*.u_wrap.*} 0}
  {fail_slots         {*.u_slots.*} 0}
  {fail_pool          {*.u_log.u_pool.*} 0}
  {diag_group         {*.u_group.*} 0}
  {log_fifo           {*.u_log.u_fifo.*} 0}
  {diag_log           {*.u_log.*} 0}
  {program_store      {*.u_store.*} 0}
  {controller         {*.u_controller.*} 0}
  {scheduler          {*.u_scheduler.*} 0}
  {registers          {*.u_regs.*} 0}
  {bridge             {*.u_bridge.*} 0}
  {tap                {*.u_tap.*} 0}
  {tdrs               {*.u_tdr_*} 0}
  {apb                {*.u_apb.*} 0}
  {access             {*.u_access.*} 0}
  {fuse_controller    {*.u_fuse_ctrl.*} 0}
  {powerup            {*.u_powerup.*} 0}
  {fault_report       {*.u_fault_report.*} 0}
  {online             {*.u_online.*} 0}
  {ecc_record         {*.u_ecc_record.*} 0}
  {hub                {u_core.u_hub.*} 0}
  {top                {*} 0}
}
