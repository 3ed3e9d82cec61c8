// OpenOCD remote_bitbang server driving the TAP pins
#ifndef HB_TB_BITBANG_H
#define HB_TB_BITBANG_H

#include <sys/types.h>

#include <string>

#include "hb_tb_env.h"

class hb_tb_bitbang {
 public:
  explicit hb_tb_bitbang(hb_tb_env& env);
  ~hb_tb_bitbang();

  // Binds 127.0.0.1 at the first free port from first_port on
  bool listen_loopback(int first_port, int tries);
  // Serves one client until it quits or the child exits; false on a time-out
  bool serve(pid_t child, double connect_seconds, double total_seconds, int& child_status);

  hb_tb_env& env;
  int port = 0;
  uint64_t commands = 0;
  uint64_t reads = 0;

 private:
  void apply(char command, std::string& reply);
  void pins(bool tck, bool tms, bool tdi);

  int listen_fd_ = -1;
  int client_fd_ = -1;
  uint64_t last_change_ps_ = 0;
};

#endif
