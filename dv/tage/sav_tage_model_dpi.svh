// DPI-C prototypes of the sav_tage reference model.
import "DPI-C" function void tage_model_new(
  int id_count,
  int tagged_entries,
  int aging_log2,
  int verbose
);
import "DPI-C" function void tage_model_cycle(
  int rst_n,
  int predict_valid,
  int predict_id,
  longint predict_pc,
  int hold,
  int accept,
  int push_valid,
  int push_taken,
  int push_path,
  int flip,
  int restore_valid,
  int restore_id,
  int restore_keep,
  int restore_push,
  int restore_taken,
  int restore_path,
  int update_valid,
  int update_id,
  int update_taken,
  int update_train,
  int ready,
  int result_valid,
  int result_id,
  int result_taken,
  int result_confident,
  int init_done,
  int alloc,
  int error,
  input bit [Tables-1:0] read,
  input bit [Tables-1:0][7:0] read_addr,
  input bit [Tables-1:0] write,
  input bit [Tables-1:0][7:0] write_addr,
  input bit [Tables-1:0][127:0] write_data
);
import "DPI-C" function int tage_model_failures();
import "DPI-C" function int tage_model_live_count();
import "DPI-C" function int tage_model_live_id(int n);
import "DPI-C" function int tage_model_oldest();
import "DPI-C" function int tage_model_depth(int id);
import "DPI-C" function int tage_model_slack();
import "DPI-C" function int tage_model_pending_depth();
import "DPI-C" function int tage_model_busy();
import "DPI-C" function longint tage_model_record_pc(int id);
import "DPI-C" function int tage_model_sweep_running();
import "DPI-C" function longint tage_model_stat(string name);
import "DPI-C" function void tage_model_report();
import "DPI-C" function string tage_model_first_failure();
