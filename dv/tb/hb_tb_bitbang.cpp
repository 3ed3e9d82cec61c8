// remote_bitbang over TCP on the loopback address
#include "hb_tb_bitbang.h"

#include <arpa/inet.h>
#include <netinet/in.h>
#include <poll.h>
#include <sys/socket.h>
#include <sys/wait.h>
#include <unistd.h>

#include <chrono>
#include <cstring>

namespace {

double seconds_since(std::chrono::steady_clock::time_point start) {
  return std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
}

}  // namespace

hb_tb_bitbang::hb_tb_bitbang(hb_tb_env& env_ref) : env(env_ref) {}

hb_tb_bitbang::~hb_tb_bitbang() {
  if (client_fd_ >= 0) close(client_fd_);
  if (listen_fd_ >= 0) close(listen_fd_);
}

bool hb_tb_bitbang::listen_loopback(int first_port, int tries) {
  for (int k = 0; k < tries; k++) {
    int fd = socket(AF_INET, SOCK_STREAM, 0);
    if (fd < 0) return false;
    int one = 1;
    setsockopt(fd, SOL_SOCKET, SO_REUSEADDR, &one, sizeof one);
    sockaddr_in addr;
    std::memset(&addr, 0, sizeof addr);
    addr.sin_family = AF_INET;
    addr.sin_addr.s_addr = htonl(INADDR_LOOPBACK);
    addr.sin_port = htons(static_cast<uint16_t>(first_port + k));
    if (bind(fd, reinterpret_cast<sockaddr*>(&addr), sizeof addr) == 0 && listen(fd, 1) == 0) {
      listen_fd_ = fd;
      port = first_port + k;
      return true;
    }
    close(fd);
  }
  return false;
}

// OpenOCD toggles TCK as fast as it can, so every pin change waits half a TCK period of
// simulated time to keep TCK at 20 MHz or below
void hb_tb_bitbang::pins(bool tck, bool tms, bool tdi) {
  Vhb_top& top = *env.top;
  uint64_t due = last_change_ps_ + env.tck.period / 2;
  if (env.now_ps < due) env.run_until_time(due);
  top.tms = tms;
  top.tdi = tdi;
  top.eval();
  if (static_cast<bool>(top.tck) != tck) {
    top.tck = tck;
    top.eval();
    if (tck) env.tck_cycles++;
  }
  last_change_ps_ = env.now_ps;
}

void hb_tb_bitbang::apply(char command, std::string& reply) {
  commands++;
  if (command >= '0' && command <= '7') {
    int value = command - '0';
    pins(value & 4, value & 2, value & 1);
  } else if (command == 'R') {
    reads++;
    reply.push_back(env.top->tdo ? '1' : '0');
  } else if (command >= 'r' && command <= 'u') {
    bool trst = (command - 'r') & 2;
    env.top->trst_n = !trst;
    env.top->eval();
  } else if (command == 'B' || command == 'b' || command == '\n' || command == '\r') {
  } else {
    env.error("remote_bitbang: unexpected command byte 0x%02x", static_cast<unsigned char>(command));
  }
}

bool hb_tb_bitbang::serve(pid_t child, double connect_seconds, double total_seconds,
                          int& child_status) {
  auto start = std::chrono::steady_clock::now();
  bool child_done = false;
  env.tck_external = true;
  env.top->tck = 0;
  env.top->eval();
  last_change_ps_ = env.now_ps;

  // Connection
  while (client_fd_ < 0) {
    pollfd wait_for{listen_fd_, POLLIN, 0};
    if (poll(&wait_for, 1, 100) > 0) client_fd_ = accept(listen_fd_, nullptr, nullptr);
    if (waitpid(child, &child_status, WNOHANG) == child) {
      child_done = true;
      break;
    }
    if (seconds_since(start) > connect_seconds) {
      env.error("OpenOCD did not connect within %.0f s", connect_seconds);
      break;
    }
  }

  // Commands until Q, end of stream or the child's exit
  bool quit = false;
  char buffer[4096];
  while (client_fd_ >= 0 && !quit) {
    if (seconds_since(start) > total_seconds) {
      env.error("OpenOCD session exceeded %.0f s", total_seconds);
      break;
    }
    pollfd wait_for{client_fd_, POLLIN, 0};
    int ready = poll(&wait_for, 1, 100);
    if (ready < 0) break;
    if (ready == 0) {
      if (!child_done && waitpid(child, &child_status, WNOHANG) == child) child_done = true;
      if (child_done) break;
      continue;
    }
    ssize_t got = read(client_fd_, buffer, sizeof buffer);
    if (got <= 0) break;
    std::string reply;
    for (ssize_t k = 0; k < got && !quit; k++) {
      if (buffer[k] == 'Q')
        quit = true;
      else
        apply(buffer[k], reply);
    }
    if (!reply.empty() && write(client_fd_, reply.data(), reply.size()) < 0) break;
  }
  if (client_fd_ >= 0) {
    close(client_fd_);
    client_fd_ = -1;
  }

  // The child gets a bounded time to exit after the session
  while (!child_done) {
    if (waitpid(child, &child_status, WNOHANG) == child) {
      child_done = true;
      break;
    }
    if (seconds_since(start) > total_seconds + 10) {
      kill(child, SIGKILL);
      waitpid(child, &child_status, 0);
      env.error("OpenOCD did not exit and was killed");
      break;
    }
    usleep(20000);
  }
  env.tck_external = false;
  env.tck.next = env.now_ps + env.tck.period / 2;
  env.tck.level = env.top->tck;
  return child_done && client_fd_ < 0;
}
