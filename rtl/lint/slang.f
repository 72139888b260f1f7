-q
-Werror
-Wextra
