// Forked runs of the simulation

#ifndef TB_FORK_H
#define TB_FORK_H

#include <sys/types.h>
#include <sys/wait.h>
#include <unistd.h>

#include <cstdio>
#include <type_traits>

#include "tb_check.h"

namespace tb {

// Run body in a forked copy of the simulation and return its result. The copy leaves with
// _exit, so it writes no coverage file and runs no destructor of the parent's state, and a body
// that throws ends the copy without a result, which fails the caller.
template <class T, class Body>
T run_forked(Body&& body, const char* what) {
  static_assert(std::is_trivially_copyable<T>::value, "a forked result is copied as bytes");
  int fds[2];
  if (pipe(fds) != 0) fatal("%s: pipe failed", what);
  fflush(stdout);
  fflush(stderr);
  const pid_t pid = fork();
  if (pid < 0) fatal("%s: fork failed", what);
  if (pid == 0) {
    close(fds[0]);
    int code = 4;
    try {
      const T out = body();
      fflush(stdout);
      code = write(fds[1], &out, sizeof out) == static_cast<ssize_t>(sizeof out) ? 0 : 3;
    } catch (...) {
      fflush(stdout);
    }
    _exit(code);
  }

  // Read the result, then reap the copy
  close(fds[1]);
  T out{};
  size_t got = 0;
  while (got < sizeof out) {
    const ssize_t n = read(fds[0], reinterpret_cast<char*>(&out) + got, sizeof out - got);
    if (n <= 0) break;
    got += static_cast<size_t>(n);
  }
  close(fds[0]);
  int status = 0;
  waitpid(pid, &status, 0);
  if (got != sizeof out || !WIFEXITED(status) || WEXITSTATUS(status) != 0)
    fatal("%s: forked run ended without its result (status 0x%x)", what, status);
  return out;
}

}  // namespace tb

#endif
